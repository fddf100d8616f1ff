// Free-running timebase and slot grid of the rsf_spr benches

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_time  <= '0;
      cal_phase <= '0;
      cal_slot  <= '0;
    end else begin
      cal_time <= cal_time + 1'b1;
      if (cal_phase == 5'(SlotCycles - 1)) begin
        cal_phase <= '0;
        cal_slot  <= cal_slot + 1'b1;
      end else begin
        cal_phase <= cal_phase + 1'b1;
      end
    end
  end
