// Bound checker for rsf_fifo: no overflow or underflow, count and order
module rsf_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic             pop,
    input logic [WIDTH-1:0] rdata,
    input logic             full,
    input logic             empty,
    input logic [CNT_W-1:0] count
);

  logic [WIDTH-1:0] model_q     [    $];
  logic [WIDTH-1:0] model_word  [DEPTH];
  logic [CNT_W-1:0] model_count;
  logic             model_push;
  logic             model_pop;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("rsf_fifo push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("rsf_fifo pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("rsf_fifo count %0d above depth", count);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count == CNT_W'(DEPTH))) && (empty == (count == '0)))
  else $error("rsf_fifo full or empty disagrees with count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count == $past(
      count
  ) + CNT_W'($past(
      push && !full
  )) - CNT_W'($past(
      pop && !empty
  )))
  else $error("rsf_fifo count step");

  // Register model of the formal proof, head at index 0. It is updated with
  // nonblocking writes, so the concurrent checks sample it like the design.
  assign model_push = push && model_count != CNT_W'(DEPTH);
  assign model_pop  = pop && model_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      if (model_pop) begin
        for (int i = 0; i + 1 < DEPTH; i++) model_word[i] <= model_word[i+1];
      end
      if (model_push) model_word[model_count-CNT_W'(model_pop)] <= wdata;
      model_count <= model_count + CNT_W'(model_push) - CNT_W'(model_pop);
    end
  end

  a_model_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count)
  else $error("rsf_fifo count %0d, model holds %0d", count, model_count);

  a_model_head :
  assert property (@(posedge clk) disable iff (!rst_n) empty || rdata == model_word[0])
  else $error("rsf_fifo head %h, model head %h", rdata, model_word[0]);

  // order scoreboard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop && !empty) begin
        if (model_q.size() == 0) begin
          $error("rsf_fifo pop with empty scoreboard");
        end else begin
          if (rdata !== model_q[0]) begin
            $error("rsf_fifo order: read %h, expected %h", rdata, model_q[0]);
          end
          void'(model_q.pop_front());
        end
      end
      if (push && !full) begin
        model_q.push_back(wdata);
      end
    end
  end

endmodule
