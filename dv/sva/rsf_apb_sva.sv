// APB4 checker, bound on the endpoint register port
module rsf_apb_sva #(
    parameter int ADDR_W   = 16,
    parameter int MAX_WAIT = 32
) (
    input wire clk,
    input wire rst_n,
    input wire [ADDR_W-1:0] paddr,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr,
    input wire irq
);
  wire setup = psel && !penable;
  wire access = psel && penable;

  // Requester
  a_enable_needs_sel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);
  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup || (access && !pready) |=> $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ));
  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  // Completer
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(pready));
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |-> !$isunknown(pslverr));
  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready && !pwrite && !pslverr |->
                   !$isunknown(
      prdata
  ));
  // Checked from the second edge in reset. A flop whose reset input starts low from a random
  // initial state sees no falling edge in simulation and is only cleared by the first clock.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !irq);

  // Bounded wait states
  logic [7:0] wait_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else if (access && !pready) wait_q <= wait_q + 8'd1;
    else wait_q <= '0;
  end

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < MAX_WAIT);
endmodule
