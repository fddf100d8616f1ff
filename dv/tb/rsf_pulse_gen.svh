// Superframe pulse, common to every endpoint

class rsf_pulse_gen;
  longint period = RSF_SF_CYCLES;
  longint next_pulse = -1;
  int width = 4;
  longint count;
  longint high_until = -1;

  // First pulse at cycle first, then one per period
  function void start(longint first);
    next_pulse = first;
  endfunction

  function bit tick(longint now);
    if (next_pulse >= 0 && now == next_pulse) begin
      high_until = now + width;
      next_pulse = now + period;
      count++;
    end
    return now < high_until;
  endfunction
endclass
