// Staging tests, included into tb_top

  localparam int STAGER_CH = 3;

  int stager_overlap_cycles;
  int stager_part_set_errors;
  bit stager_stop;

  // A staging job holds part of its units while it waits for the rest
  function automatic bit stager_partial(int s);
    int state;
    int count;
    state = int'(u_dut.u_buf.u_stager.state_reg[s]);
    count = int'(u_dut.u_buf.u_stager.count_reg[s]);
    return state >= 1 && state <= 4 && count >= 1 && count <= 3;
  endfunction

  // Watch the stager and the bus of every channel. A part-set job whose first
  // codewords have landed while its channel sends program data is an overlap
  // of one member's fetch with the data output of the one before it.
  task automatic stager_watch();
    int part_sets[8];
    while (!stager_stop) begin
      @(posedge clk);
      foreach (part_sets[c]) part_sets[c] = 0;
      for (int s = 0; s < 16; s++) begin
        int c;
        if (!stager_partial(s)) continue;
        c = int'(u_dut.u_buf.u_stager.chan_reg[s]);
        part_sets[c]++;
        if (c == STAGER_CH && u_dut.u_buf.u_stager.beats_reg[s] != 0 &&
            u_dut.g_chan[STAGER_CH].u_chan.u_if.state_reg == 4'd9) begin
          stager_overlap_cycles++;
        end
      end
      foreach (part_sets[c]) begin
        if (part_sets[c] > 1) begin
          if (stager_part_set_errors == 0) begin
            $display("stager: %0d jobs of channel %0d hold part of their units at cycle %0d",
                     part_sets[c], c, cycle);
          end
          stager_part_set_errors++;
        end
      end
    end
  endtask

  // Two rounds of one program on each of the 16 LUNs of one channel, so that
  // the channel's eight units are always short, then a read of every page.
  // The scoreboard checks the die pages and the read data against the
  // reference model.
  task automatic test_stage_overlap();
    stager_overlap_cycles = 0;
    stager_part_set_errors = 0;
    stager_stop = 0;
    bring_up();

    fork
      stager_watch();
    join_none

    for (int round = 0; round < 2; round++) begin
      for (int lun = 0; lun < 16; lun++) begin
        fw.post(make_program(STAGER_CH, lun / 2, lun % 2, 20'h03100 + 16 * round + lun));
      end
    end
    fw.doorbell(1);
    fw.wait_idle(3_000_000);
    stager_stop = 1;

    for (int round = 0; round < 2; round++) begin
      for (int lun = 0; lun < 16; lun++) begin
        fw.post(make_read(STAGER_CH, lun / 2, lun % 2, 20'h03100 + 16 * round + lun, 4'hf));
      end
    end
    fw.doorbell(0);
    fw.wait_idle(3_000_000);

    $display("stage_overlap: %0d cycles of fetch beside program data out on channel %0d",
             stager_overlap_cycles, STAGER_CH);
    sb.check(stager_overlap_cycles > 0, "no staging fetch overlapped the program data output of the channel");
    sb.check(stager_part_set_errors == 0,
             $sformatf("%0d cycles with two part-set staging jobs on one channel", stager_part_set_errors));
  endtask

  function automatic bit stager_defaults(string name);
    case (name)
      "stage_overlap": max_cycles = 3_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic stager_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "stage_overlap": test_stage_overlap();
      default: found = 1'b0;
    endcase
  endtask
