// Behavioral stand-in for rsf_rob_rel in the rsf_rob unit testbenches
module rsf_rob_rel (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        csr_enable,
    input  logic [12:0] csr_delay,
    input  logic [ 8:0] csr_sched_part,
    input  logic [47:0] cal_time,
    input  logic        cal_locked,
    input  logic        cal_sf_start,
    input  logic        arr_valid,
    input  logic [ 1:0] arr_plane,
    input  logic [23:0] arr_ts,
    output logic        arr_ok,
    output logic [ 5:0] arr_drop,
    output logic [23:0] arr_rel,
    input  logic        enq_valid,
    input  logic [ 1:0] enq_plane,
    input  logic [ 8:0] enq_addr,
    input  logic [23:0] enq_rel,
    output logic        rel_valid,
    output logic [ 8:0] rel_addr,
    output logic [ 1:0] rel_plane,
    output logic        rel_drop,
    output logic        rel_mismatch,
    output logic        rel_stepped,
    output logic [ 9:0] sched_cells,
    output logic        chk_parity,
    output logic        chk_relcmp,
    output logic        chk_tvec,
    input  logic        sm_latent,
    input  logic        sm_tv_req
);

  localparam int MinLead = 8;
  localparam int Lead = 2;

  int unsigned        q_addr      [4] [$];
  int unsigned        q_rel       [4] [$];
  int unsigned        tail        [4];
  bit                 tail_valid  [4];
  int                 held;
  int                 admitted;

  // Admission in two stages like the RTL: the release time is taken in the
  // arrival cycle, the checks run in the next, and the decision is
  // registered, so arr_ok follows arr_valid by two cycles.
  logic               adm_valid_q;
  logic        [ 1:0] adm_plane_q;
  logic        [23:0] adm_rel_q;
  logic        [ 5:0] drop;
  logic               accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_valid_q <= 1'b0;
      adm_plane_q <= '0;
      adm_rel_q   <= '0;
    end else begin
      adm_valid_q <= arr_valid;
      if (arr_valid) begin
        adm_plane_q <= arr_plane;
        adm_rel_q   <= arr_ts + 24'(csr_delay);
      end
    end
  end

  always_comb begin
    int unsigned ahead;
    ahead = (int'(adm_rel_q) - int'(cal_time[23:0])) & 24'hFF_FFFF;
    drop  = '0;
    if (!cal_locked) drop[5] = 1'b1;
    else if (ahead >= 24'h80_0000 || ahead == 0) drop[0] = 1'b1;
    else if (ahead < MinLead) drop[1] = 1'b1;
    else if (ahead > int'(csr_delay) + 64) drop[2] = 1'b1;
    else if (admitted >= int'(csr_sched_part)) drop[3] = 1'b1;
    else if (tail_valid[adm_plane_q] && ((int'(adm_rel_q) - int'(tail[adm_plane_q])) & 24'hFF_FFFF) >= 24'h80_0000)
      drop[4] = 1'b1;
    else if (tail_valid[adm_plane_q] && adm_rel_q == 24'(tail[adm_plane_q])) drop[4] = 1'b1;
    accept = adm_valid_q && drop == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_ok   <= 1'b0;
      arr_drop <= '0;
      arr_rel  <= '0;
    end else begin
      arr_ok   <= accept;
      arr_drop <= adm_valid_q ? drop : '0;
      if (accept) arr_rel <= adm_rel_q;
    end
  end

  // queues and release, asserted in cycle T - Lead - 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 4; p++) begin
        q_addr[p].delete();
        q_rel[p].delete();
        tail_valid[p] <= 1'b0;
      end
      held      <= 0;
      admitted  <= 0;
      rel_valid <= 1'b0;
      rel_drop  <= 1'b0;
      rel_addr  <= '0;
      rel_plane <= '0;
    end else begin
      automatic int adm = admitted;
      rel_valid <= 1'b0;
      rel_drop  <= 1'b0;
      if (accept) begin
        tail[adm_plane_q] <= adm_rel_q;
        tail_valid[adm_plane_q] <= 1'b1;
        adm++;
      end
      if (enq_valid) begin
        q_addr[enq_plane].push_back(enq_addr);
        q_rel[enq_plane].push_back(enq_rel);
      end
      for (int p = 0; p < 4; p++) begin
        if (q_rel[p].size() != 0 && q_rel[p][0] == ((cal_time[23:0] + 1 + Lead + 2) & 24'hFF_FFFF)) begin
          rel_valid <= 1'b1;
          rel_addr  <= 9'(q_addr[p][0]);
          rel_plane <= 2'(p);
          void'(q_addr[p].pop_front());
          void'(q_rel[p].pop_front());
          adm--;
        end
      end
      admitted <= adm;
    end
  end

  assign rel_mismatch = 1'b0;
  assign rel_stepped  = 1'b0;
  assign sched_cells  = 10'(admitted);
  assign chk_parity   = 1'b0;
  assign chk_relcmp   = 1'b0;
  assign chk_tvec     = 1'b0;

  wire unused_model = ^{csr_enable, cal_sf_start, sm_latent, sm_tv_req, cal_time[47:24], held};

endmodule
