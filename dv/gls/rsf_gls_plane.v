`timescale 1ns / 10ps
// One switch plane between two endpoints, routing whole cells by destination
module rsf_gls_plane #(
    parameter integer KaTimeout = 1024
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] tx_data,
    input  wire [ 1:0] tx_valid,
    output reg  [ 1:0] tx_credit,
    output reg  [63:0] rx_data,
    output reg  [ 1:0] rx_valid,
    input  wire [ 1:0] rx_credit,
    output reg  [31:0] errors
);

  localparam integer Beats = 18;
  localparam integer Depth = 8;
  localparam integer BufferCells = 4;
  localparam [3:0] Full = Depth;

  // one queue per source and destination, queue = 2 * source + destination
  reg     [31:0] cell_mem    [0:4*Depth*Beats-1];
  reg     [ 3:0] head        [              0:3];
  reg     [ 3:0] tail        [              0:3];
  reg     [ 4:0] in_beat     [              0:1];
  reg            in_dest     [              0:1];
  reg     [ 2:0] owed        [              0:1];
  reg     [15:0] silent      [              0:1];
  reg     [ 4:0] out_beat    [              0:1];
  reg            out_busy    [              0:1];
  reg            out_source  [              0:1];
  reg            last_source [              0:1];
  reg     [ 2:0] out_credit  [              0:1];
  integer        ep;
  integer        queue;
  integer        pick;
  integer        owed_next;
  integer        credit_next;
  integer        new_errors;

  function integer slot;
    input integer queue_index;
    input integer cell_index;
    input integer beat;
    begin
      slot = (queue_index * Depth + cell_index % Depth) * Beats + beat;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_credit <= 2'b00;
      rx_valid <= 2'b00;
      rx_data <= 64'd0;
      errors <= 32'd0;
      for (queue = 0; queue < 4; queue = queue + 1) begin
        head[queue] <= 4'd0;
        tail[queue] <= 4'd0;
      end
      for (ep = 0; ep < 2; ep = ep + 1) begin
        in_beat[ep] <= 5'd0;
        in_dest[ep] <= 1'b0;
        owed[ep] <= BufferCells;
        silent[ep] <= 16'd0;
        out_beat[ep] <= 5'd0;
        out_busy[ep] <= 1'b0;
        out_source[ep] <= 1'b0;
        last_source[ep] <= 1'b0;
        out_credit[ep] <= 3'd0;
      end
    end else begin
      new_errors = 0;
      for (ep = 0; ep < 2; ep = ep + 1) begin
        owed_next = owed[ep];

        // cells in from endpoint ep, whose buffer entry is free at once
        if (tx_valid[ep]) begin
          silent[ep] <= 16'd0;
          queue = 2 * ep + ((in_beat[ep] == 0) ? tx_data[32*ep+28] : in_dest[ep]);
          if (in_beat[ep] == 0) begin
            in_dest[ep] <= tx_data[32*ep+28];
            if (tx_data[32*ep+29+:3] != 3'd0) begin
              $display("ERROR plane model: cell for endpoint %0d", tx_data[32*ep+28+:4]);
              new_errors = new_errors + 1;
            end
          end
          cell_mem[slot(queue, tail[queue], in_beat[ep])] <= tx_data[32*ep+:32];
          if (in_beat[ep] == Beats - 1) begin
            in_beat[ep] <= 5'd0;
            tail[queue] <= tail[queue] + 1'b1;
            owed_next = owed_next + 1;
            if (tail[queue] - head[queue] == Full) begin
              $display("ERROR plane model: queue %0d overflows", queue);
              new_errors = new_errors + 1;
            end
          end else begin
            in_beat[ep] <= in_beat[ep] + 1'b1;
          end
        end else if (silent[ep] == KaTimeout - 1) begin
          silent[ep] <= 16'd0;
          owed_next = BufferCells;
        end else begin
          silent[ep] <= silent[ep] + 1'b1;
        end

        // link credits back to the transmitter, one a cycle
        tx_credit[ep] <= owed_next != 0;
        if (owed_next != 0) begin
          owed_next = owed_next - 1;
        end
        owed[ep] <= owed_next;

        // cells out to endpoint ep, taking the two sources in turn
        credit_next = out_credit[ep] + rx_credit[ep];
        if (credit_next > BufferCells) begin
          credit_next = BufferCells;
        end
        if (out_busy[ep]) begin
          queue = 2 * out_source[ep] + ep;
          rx_valid[ep] <= 1'b1;
          rx_data[32*ep+:32] <= cell_mem[slot(queue, head[queue], out_beat[ep])];
          if (out_beat[ep] == Beats - 1) begin
            out_busy[ep] <= 1'b0;
            head[queue]  <= head[queue] + 1'b1;
          end
          out_beat[ep] <= out_beat[ep] + 1'b1;
        end else begin
          rx_valid[ep] <= 1'b0;
          pick = -1;
          if (tail[2*(1-last_source[ep])+ep] != head[2*(1-last_source[ep])+ep]) begin
            pick = 1 - last_source[ep];
          end else if (tail[2*last_source[ep]+ep] != head[2*last_source[ep]+ep]) begin
            pick = last_source[ep];
          end
          if (pick >= 0 && credit_next != 0) begin
            out_busy[ep] <= 1'b1;
            out_source[ep] <= pick;
            last_source[ep] <= pick;
            out_beat[ep] <= 5'd0;
            credit_next = credit_next - 1;
          end
        end
        out_credit[ep] <= credit_next;
      end
      errors <= errors + new_errors;
    end
  end

endmodule
