// Bank of wrapping statistics counters, loaded by software
module rsf_csr_cnt #(
    parameter integer NUM   = 32,
    parameter integer CNT_W = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [      NUM-1:0] event_in,
    input  wire [      NUM-1:0] event_twice,
    input  wire [      NUM-1:0] load,
    input  wire [    CNT_W-1:0] load_value,
    output wire [NUM*CNT_W-1:0] count
);

  // A load and an event in the same cycle leave the written value plus the
  // events. event_twice adds a second event of the same kind in that cycle.
  genvar index;
  generate
    for (index = 0; index < NUM; index = index + 1) begin : g_counter
      reg  [CNT_W-1:0] count_q;
      wire [CNT_W-1:0] increment;

      assign increment = {{(CNT_W - 1) {1'b0}}, event_in[index]} +
                         {{(CNT_W - 1) {1'b0}}, event_twice[index]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CNT_W{1'b0}};
        end else if (load[index]) begin
          count_q <= load_value + increment;
        end else if (event_in[index] | event_twice[index]) begin
          count_q <= count_q + increment;
        end
      end

      assign count[index*CNT_W+:CNT_W] = count_q;
    end
  endgenerate

endmodule
