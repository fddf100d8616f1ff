// Resequencing memory model for the rsm unit tests

bit     [511:0] memory      [CELLS];
bit             in_use      [CELLS];
int             owner_win   [CELLS];
bit     [  2:0] owner_epoch [CELLS];
int             free_addr   [    $];
bit             read_pending = 0;
bit     [  8:0] read_addr;

// memory read port, one cycle of latency
task automatic drive_memory();
  rob_rd_valid = read_pending;
  if (read_pending) rob_rd_data = memory[read_addr];
  rob_rd_ready = $urandom_range(99) < 80;
endtask

task automatic check_free();
  if (!rsm_free_valid) return;
  if (!in_use[rsm_free_addr]) begin
    fail($sformatf("free of address %0d that is not in use", rsm_free_addr));
    return;
  end
  if (rsm_free_win != owner_win[rsm_free_addr] || rsm_free_epoch != owner_epoch[rsm_free_addr])
    fail($sformatf(
         "free of %0d as window %0d epoch %0d, expected %0d epoch %0d",
         rsm_free_addr,
         rsm_free_win,
         rsm_free_epoch,
         owner_win[rsm_free_addr],
         owner_epoch[rsm_free_addr]
         ));
  in_use[rsm_free_addr] = 0;
  free_addr.push_back(rsm_free_addr);
endtask
