`timescale 1ns / 10ps
// Gate-level run of the two-port RAM wrapper on its two macros
module tb_gls_rsf_ram_2p;

  localparam integer Depth = 2048;
  localparam integer Width = 32;
  localparam integer AddrW = 11;
  localparam integer Words = 64;

  reg                 clk;
  reg                 rst_n;
  reg                 a_en;
  reg                 a_we;
  reg     [AddrW-1:0] a_addr;
  reg     [Width-1:0] a_wdata;
  wire    [Width-1:0] a_rdata;
  reg                 b_en;
  reg                 b_we;
  reg     [AddrW-1:0] b_addr;
  reg     [Width-1:0] b_wdata;
  wire    [Width-1:0] b_rdata;

  reg     [AddrW-1:0] word_addr[0:Words-1];
  reg     [Width-1:0] word_data[0:Words-1];
  integer             errors;
  integer             index;

  rsf_ram_2p dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_en   (a_en),
      .a_we   (a_we),
      .a_addr (a_addr),
      .a_wdata(a_wdata),
      .a_rdata(a_rdata),
      .b_en   (b_en),
      .b_we   (b_we),
      .b_addr (b_addr),
      .b_wdata(b_wdata),
      .b_rdata(b_rdata)
  );

  initial clk = 1'b0;
  always #7.8125 clk = ~clk;

  // Port A reads word index while port B reads the word after it, which
  // sits in the other bank for every second index.
  task read_pair;
    input integer first;
    begin
      @(negedge clk);
      a_en   = 1'b1;
      a_we   = 1'b0;
      a_addr = word_addr[first];
      b_en   = 1'b1;
      b_we   = 1'b0;
      b_addr = word_addr[(first+1)%Words];
      @(negedge clk);
      a_en = 1'b0;
      b_en = 1'b0;
      if (a_rdata !== word_data[first]) begin
        $display("ERROR port A word %h read %h, written %h", word_addr[first], a_rdata,
                 word_data[first]);
        errors = errors + 1;
      end
      if (b_rdata !== word_data[(first+1)%Words]) begin
        $display("ERROR port B word %h read %h, written %h", word_addr[(first+1)%Words], b_rdata,
                 word_data[(first+1)%Words]);
        errors = errors + 1;
      end

      // read data holds without a new read
      @(negedge clk);
      if (a_rdata !== word_data[first] || b_rdata !== word_data[(first+1)%Words]) begin
        $display("ERROR read data did not hold for words %h and %h", word_addr[first],
                 word_addr[(first+1)%Words]);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    a_en = 1'b0;
    a_we = 1'b0;
    a_addr = {AddrW{1'b0}};
    a_wdata = {Width{1'b0}};
    b_en = 1'b0;
    b_we = 1'b0;
    b_addr = {AddrW{1'b0}};
    b_wdata = {Width{1'b0}};

    // distinct words spread over both banks
    for (index = 0; index < Words; index = index + 1) begin
      word_addr[index] = (index * 613 + (index % 2) * (Depth / 2)) % Depth;
      word_data[index] = 32'h9e3779b9 * (index + 1);
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // writes, even words on port A and odd words on port B
    for (index = 0; index < Words; index = index + 2) begin
      @(negedge clk);
      a_en = 1'b1;
      a_we = 1'b1;
      a_addr = word_addr[index];
      a_wdata = word_data[index];
      b_en = 1'b1;
      b_we = 1'b1;
      b_addr = word_addr[index+1];
      b_wdata = word_data[index+1];
    end
    @(negedge clk);
    a_en = 1'b0;
    b_en = 1'b0;

    for (index = 0; index < Words; index = index + 1) begin
      read_pair(index);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
