// APB4 requester for one endpoint

class rsf_apb_req;
  bit write;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  longint start_time;
  longint end_time;
endclass

class rsf_apb_master;
  localparam int IDLE = 0;
  localparam int SETUP = 1;
  localparam int ACCESS = 2;

  rsf_apb_req queue[$];
  rsf_apb_req current;
  int state = IDLE;

  bit psel;
  bit penable;
  bit pwrite;
  bit [15:0] paddr;
  bit [31:0] pwdata;

  // in_reset is the reset level for the coming cycle, so a queued access starts in the first cycle out of reset
  function void tick(bit in_reset, bit pready, bit [31:0] prdata, bit pslverr, longint now);
    if (in_reset) begin
      if (current != null) begin
        current.aborted = 1;
        current.done = 1;
        current = null;
      end
      state = IDLE;
      psel = 0;
      penable = 0;
      return;
    end

    if (state == ACCESS && pready) begin
      current.rdata = prdata;
      current.slverr = pslverr;
      current.end_time = now;
      current.done = 1;
      current = null;
      state = IDLE;
      psel = 0;
      penable = 0;
    end else if (state == SETUP) begin
      penable = 1;
      state   = ACCESS;
    end

    if (state == IDLE && queue.size() > 0) begin
      current = queue.pop_front();
      current.start_time = now;
      psel = 1;
      penable = 0;
      pwrite = current.write;
      paddr = current.addr;
      pwdata = current.write ? current.wdata : 32'h0;
      state = SETUP;
    end
  endfunction
endclass

// Per-endpoint reset control; the reset is held low while the cycle count is below release_at
class rsf_reset_ctrl;
  longint release_at[TB_NUM_EP];
  bit level[TB_NUM_EP];
  bit ran[TB_NUM_EP];

  function new();
    for (int e = 0; e < TB_NUM_EP; e++) release_at[e] = 8;
  endfunction
endclass
