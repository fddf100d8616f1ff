// Up/down state of one plane. A down plane comes up once four of our own
// keepalives have come back with consecutive counts. An up plane goes down
// when its receiver has been silent, or its transmitter has waited for a link
// credit, for the keepalive timeout, and the link then restarts.
module rsf_spr_health (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sm_latent,
    input  wire        csr_enable,
    input  wire        rx_silent,
    input  wire        tx_stall,
    input  wire        ka_valid,
    input  wire [15:0] ka_count,
    output wire        plane_up,
    output wire        link_restart,
    output wire        parity_err,
    output wire        fsm_err
);

  `include "rsf_fsm_codes.vh"

  localparam [RSF_FSM_W-1:0] StDown = RSF_FSM_S1;
  localparam [RSF_FSM_W-1:0] StUp = RSF_FSM_S2;
  localparam [RSF_FSM_W-1:0] StFault = RSF_FSM_S3;
  localparam integer RunW = 3;
  localparam [RunW-1:0] RunNeeded = 3'd4;

  wire [RSF_FSM_W-1:0] state_q;
  reg  [RSF_FSM_W-1:0] state_d;
  wire [         15:0] last_q;
  wire [     RunW-1:0] run_q;
  wire [     RunW-1:0] run_next;
  reg  [     RunW-1:0] run_d;
  reg                  restart;
  reg                  fault;
  wire [          2:0] err_vec;

  // Keepalive run
  assign run_next = ((run_q != {RunW{1'b0}}) && (ka_count == last_q + 1'b1)) ?
                    ((run_q == RunNeeded) ? run_q : run_q + 1'b1) : {{(RunW - 1) {1'b0}}, 1'b1};

  // State machine
  always @* begin
    state_d = state_q;
    run_d   = ka_valid ? run_next : run_q;
    restart = 1'b0;
    fault   = 1'b0;
    case (state_q)
      StDown: begin
        if (!csr_enable) begin
          run_d = {RunW{1'b0}};
        end else if (ka_valid && (run_next == RunNeeded)) begin
          state_d = StUp;
        end
      end
      StUp: begin
        if (!csr_enable || rx_silent || tx_stall) begin
          state_d = StDown;
          run_d   = {RunW{1'b0}};
          restart = 1'b1;
        end
      end
      StFault: begin
        fault = 1'b1;
      end
      default: begin
        state_d = StFault;
        fault   = 1'b1;
      end
    endcase
  end

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(StDown)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (state_d),
      .q    (state_q),
      .err  (err_vec[0])
  );

  rsf_preg #(
      .WIDTH(RunW)
  ) u_run (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (run_d),
      .q    (run_q),
      .err  (err_vec[1])
  );

  rsf_preg #(
      .WIDTH(16)
  ) u_last (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (ka_valid),
      .d    (ka_count),
      .q    (last_q),
      .err  (err_vec[2])
  );

  assign plane_up     = (state_q == StUp);
  assign link_restart = restart;
  assign parity_err   = |err_vec;
  assign fsm_err      = fault;

endmodule
