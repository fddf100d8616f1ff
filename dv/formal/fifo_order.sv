// Formal harness of rsf_fifo against a shift-register queue model
module fifo_order #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 8,
    parameter int CNT_W = 4
) (
    input logic             clk,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic             pop
);

  logic             rst_n;
  logic             started = 1'b0;
  logic [WIDTH-1:0] rdata;
  logic             full;
  logic             empty;
  logic [CNT_W-1:0] count;
  logic             err;
  logic [WIDTH-1:0] model          [DEPTH];
  logic [CNT_W-1:0] model_count;
  logic             push_ok;
  logic             pop_ok;

  rsf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (1'b0),
      .push (push),
      .wdata(wdata),
      .pop  (pop),
      .rdata(rdata),
      .full (full),
      .empty(empty),
      .count(count),
      .err  (err)
  );

  // reset in the first cycle
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n   = started;

  // queue model, head at index 0
  assign push_ok = push && model_count != CNT_W'(DEPTH);
  assign pop_ok  = pop && model_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      if (pop_ok) begin
        for (int i = 0; i + 1 < DEPTH; i++) model[i] <= model[i+1];
      end
      if (push_ok) model[model_count-CNT_W'(pop_ok)] <= wdata;
      model_count <= model_count + CNT_W'(push_ok) - CNT_W'(pop_ok);
    end
  end

  // Every accepted word leaves once and in order, so rdata must be the
  // model's head whenever the queue holds anything.
  always_comb begin
    if (rst_n) begin
      assert (count == model_count);
      assert (empty == (model_count == '0));
      assert (full == (model_count == CNT_W'(DEPTH)));
      assert (empty || rdata == model[0]);
      assert (!err);
    end
  end

endmodule
