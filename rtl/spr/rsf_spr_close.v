// Close cells owed on planes that left the active mask while up. When the
// active plane mask takes a plane out, every enabled peer is owed one close
// cell on that plane, which follows our last data cell there because a plane
// keeps its order. The owed bits go when the plane comes back or goes down.
module rsf_spr_close (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sm_latent,
    input  wire        csr_enable,
    input  wire        crd_quiet,
    input  wire [ 3:0] plane_leave,
    input  wire [ 3:0] plane_up,
    input  wire [ 3:0] plane_active,
    input  wire [15:0] peer_mask,
    input  wire        sent_valid,
    input  wire [ 1:0] sent_plane,
    input  wire [ 3:0] sent_peer,
    output wire [ 3:0] close_any,
    output wire [15:0] close_peer,
    output wire        err
);

  `include "rsf_params.vh"

  localparam integer Planes = RSF_NUM_PLANES;
  localparam integer Peers = RSF_NUM_EP;

  wire    [Planes*Peers-1:0] owed_q;
  reg     [Planes*Peers-1:0] owed_d;
  reg     [    RSF_EP_W-1:0] lowest     [0:Planes-1];
  integer                    plane;
  integer                    scan_plane;
  integer                    scan_peer;

  // No data leaves in the quiet period, so nothing needs closing then
  always @* begin
    owed_d = owed_q;
    for (plane = 0; plane < Planes; plane = plane + 1) begin
      if (!csr_enable || crd_quiet) begin
        owed_d[plane*Peers+:Peers] = {Peers{1'b0}};
      end else if (plane_leave[plane]) begin
        owed_d[plane*Peers+:Peers] = peer_mask;
      end else if (plane_active[plane] || !plane_up[plane]) begin
        owed_d[plane*Peers+:Peers] = {Peers{1'b0}};
      end else if (sent_valid && (sent_plane == plane[RSF_PLANE_W-1:0])) begin
        owed_d[plane*Peers+:Peers] = owed_q[plane*Peers+:Peers] &
                                     ~({{(Peers - 1) {1'b0}}, 1'b1} << sent_peer);
      end
    end
  end

  rsf_preg #(
      .WIDTH(Planes * Peers)
  ) u_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (owed_d),
      .q    (owed_q),
      .err  (err)
  );

  // Lowest owed peer per plane
  always @* begin
    for (scan_plane = 0; scan_plane < Planes; scan_plane = scan_plane + 1) begin
      lowest[scan_plane] = {RSF_EP_W{1'b0}};
      for (scan_peer = Peers - 1; scan_peer >= 0; scan_peer = scan_peer - 1) begin
        if (owed_q[scan_plane*Peers+scan_peer]) begin
          lowest[scan_plane] = scan_peer[RSF_EP_W-1:0];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < Planes; g = g + 1) begin : g_plane
      assign close_any[g] = |owed_q[g*Peers+:Peers];
      assign close_peer[g*RSF_EP_W+:RSF_EP_W] = lowest[g];
    end
  endgenerate

endmodule
