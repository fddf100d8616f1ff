// Round robin over 64 requests in two levels of eight, which keeps the
// arbiter carry chains short. Each group keeps its own pointer and moves it
// only when the group wins.
module rsf_spr_pick (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire [63:0] req,
    input  wire        advance,
    output wire [ 5:0] idx,
    output wire        any,
    output wire        err
);

  localparam integer Groups = 8;
  localparam integer GroupW = 3;

  wire [       Groups-1:0] group_any;
  wire [GroupW*Groups-1:0] member_idx;
  wire [       Groups-1:0] member_err;
  wire [       GroupW-1:0] group_idx;
  wire                     group_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [Groups*Groups-1:0] unused_member_grant;
  wire [       Groups-1:0] unused_group_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < Groups; g = g + 1) begin : g_group
      rsf_rr_arb #(
          .N    (Groups),
          .IDX_W(GroupW)
      ) u_member (
          .clk      (clk),
          .rst_n    (rst_n),
          .lat      (lat),
          .req      (req[Groups*g+:Groups]),
          .advance  (advance && (group_idx == g)),
          .grant    (unused_member_grant[Groups*g+:Groups]),
          .grant_idx(member_idx[GroupW*g+:GroupW]),
          .any      (group_any[g]),
          .err      (member_err[g])
      );
    end
  endgenerate

  rsf_rr_arb #(
      .N    (Groups),
      .IDX_W(GroupW)
  ) u_group (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (group_any),
      .advance  (advance),
      .grant    (unused_group_grant),
      .grant_idx(group_idx),
      .any      (any),
      .err      (group_err)
  );

  assign idx = {group_idx, member_idx[GroupW*group_idx+:GroupW]};
  assign err = group_err | (|member_err);

endmodule
