// NV-DDR3 bring-up and channel tests, included into tb_top

  // Programs on the given LUNs (channel * 16 + target * 2 + LUN select), then a full read of each
  task automatic ddr_program_then_read(int luns[$], int row_base);
    foreach (luns[i]) fw.post(make_program(luns[i] / 16, (luns[i] / 2) % 8, luns[i] % 2, row_base + i));
    fw.doorbell(1);
    fw.wait_idle(2_000_000);
    foreach (luns[i]) fw.post(make_read(luns[i] / 16, (luns[i] / 2) % 8, luns[i] % 2, row_base + i, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(2_000_000);
  endtask

  // Every DQ bit of every channel sits inside the die model's passing window
  task automatic check_trained_taps();
    for (int c = 0; c < 8; c++) begin
      for (int b = 0; b < 8; b++) begin
        int lo;
        int hi;
        int tap;
        mnf_nand_pkg::skew_window(c, b, lo, hi);
        tap = int'(phy_dly_tap[32*c+4*b+:4]);
        sb.check(tap >= lo && tap <= hi,
                 $sformatf("channel %0d DQ%0d trained to tap %0d, window %0d to %0d", c, b, tap, lo, hi));
      end
    end
  endtask

  // One program and one read on one LUN
  task automatic test_ddr_one_lun();
    int luns[$];
    bring_up();
    check_trained_taps();
    luns.push_back(2 * 16 + 3 * 2 + 1);
    ddr_program_then_read(luns, 20'h00a10);
  endtask

  // Both LUNs of one target, so their confirms and polls interleave
  task automatic test_ddr_two_luns();
    int luns[$];
    bring_up();
    luns.push_back(5 * 16 + 6 * 2);
    luns.push_back(5 * 16 + 6 * 2 + 1);
    ddr_program_then_read(luns, 20'h00b20);
  endtask

  // Every LUN of one channel
  task automatic test_ddr_one_channel();
    int luns[$];
    bring_up();
    for (int lun = 0; lun < 16; lun++) luns.push_back(16 + lun);
    ddr_program_then_read(luns, 20'h00c30);
  endtask

  // Back-to-back page reads of one LUN on an idle channel. From the die trace,
  // the bus time of read k beside its data is the gap from the end of read
  // k-1's data to read k's 30h, plus the time from the die going ready to
  // the end of read k's data, less the data beats (four bytes a cycle). On an
  // idle channel the gaps that another target could fill count as well. The
  // die logs a data burst only when the next one starts, so the last read is
  // left out.
  localparam int BUS_BUDGET_CYCLES = 360;

  task automatic test_ddr_read_bus_time();
    int ch;
    int tgt;
    int lunsel;
    int row;
    int reads;
    longint confirm[$];
    longint ready[$];
    longint data_end[$];
    longint data_bytes[$];
    ch = 3;
    tgt = 2;
    lunsel = 1;
    row = 20'h00d40;
    reads = 5;
    // plain page reads, so no cache read chain
    fw.sched_ctrl = 32'h6;
    bring_up();
    void'(model.preload(ch, tgt, lunsel, row));
    sb.check_trace();
    sb.keep_trace = 1;
    for (int i = 0; i < reads; i++) fw.post(make_read(ch, tgt, lunsel, row, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.channel != ch || entry.target != tgt || entry.lun != lunsel) continue;
      case (entry.kind)
        mnf_nand_pkg::TR_READ: begin
          confirm.push_back(entry.cycle);
          data_bytes.push_back(0);
          data_end.push_back(0);
        end
        mnf_nand_pkg::TR_DONE: ready.push_back(entry.cycle);
        mnf_nand_pkg::TR_DATA_OUT: begin
          if (data_bytes.size() != 0) begin
            data_bytes[$] += entry.bytes;
            data_end[$] = entry.cycle;
          end
        end
        default: ;
      endcase
    end
    sb.check(confirm.size() == reads && ready.size() == reads,
             $sformatf("trace shows %0d reads and %0d ready events, expected %0d", confirm.size(),
                       ready.size(), reads));
    if (confirm.size() != reads || ready.size() != reads) return;

    for (int k = 1; k < reads - 1; k++) begin
      longint to_confirm;
      longint from_ready;
      longint beats;
      longint beside;
      to_confirm = confirm[k] - data_end[k-1];
      from_ready = data_end[k] - ready[k];
      beats = data_bytes[k] / 4;
      beside = to_confirm + from_ready - beats;
      sb.check(data_bytes[k] >= 18432, $sformatf("read %0d moved %0d bytes", k, data_bytes[k]));
      $display("BUS read %0d: %0d cycles to its 30h, %0d from ready to the end of data, %0d data beats, %0d cycles (%0.1f ns) beside the data, budget %0d",
               k, to_confirm, from_ready, beats, beside, 2.5 * real'(beside), BUS_BUDGET_CYCLES);
      sb.check(beside <= BUS_BUDGET_CYCLES,
               $sformatf("read %0d takes %0d bus cycles beside its data, budget %0d", k, beside,
                         BUS_BUDGET_CYCLES));
    end
  endtask

  // A die that stays busy past LTIM_TIMEOUT: the program ends with TIMEOUT,
  // the LUN then refuses work with LUN_FAILED, and a RESET of the target
  // clears the mark. The reset also puts the target back in SDR mode while
  // the channel stays in NV-DDR3, so no traffic follows it.
  task automatic test_ddr_lun_timeout(bit with_reset);
    localparam byte unsigned ST_LUN_FAILED = 8'h0b;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    nfc_cmd cmd;
    bit [31:0] value;
    fw.ltim[7] = 40_000;
    bring_up();
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = 10_000_000;

    cmd = make_program(6, 4, 0, 20'h00e50);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_TIMEOUT] = 1;
    fw.doorbell(1);
    fw.wait_idle(200_000);
    fw.read_reg(R_CH0 + 16'(16 * 6 + 4), value);
    sb.check(value[15:0] == 16'h0100, $sformatf("CH_STATUS of channel 6 reads %04h after the timeout", value[15:0]));

    cmd = fw.new_cmd(OP_ERASE, 6, 4, 0, 20'h03300, 4'h0);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_LUN_FAILED] = 1;
    fw.doorbell(1);
    fw.wait_idle(100_000);
    sb.check(sb.traced_erases == 0, "an erase reached a LUN marked failed");
    if (!with_reset) return;

    fw.submit(fw.new_cmd(OP_RESET, 6, 4, 0, 0, 4'h0));
    fw.wait_idle(200_000);
    fw.read_reg(R_CH0 + 16'(16 * 6 + 4), value);
    sb.check(value[15:0] == 16'h0000, $sformatf("CH_STATUS of channel 6 reads %04h after the reset", value[15:0]));
  endtask

  function automatic bit ddr_defaults(string name);
    case (name)
      "ddr_one_lun", "ddr_two_luns": max_cycles = 400_000;
      "ddr_one_channel": max_cycles = 1_000_000;
      "ddr_read_bus_time": max_cycles = 400_000;
      "ddr_lun_timeout", "ddr_lun_timeout_reset": max_cycles = 600_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic ddr_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "ddr_one_lun": test_ddr_one_lun();
      "ddr_two_luns": test_ddr_two_luns();
      "ddr_one_channel": test_ddr_one_channel();
      "ddr_read_bus_time": test_ddr_read_bus_time();
      "ddr_lun_timeout": test_ddr_lun_timeout(0);
      "ddr_lun_timeout_reset": test_ddr_lun_timeout(1);
      default: found = 1'b0;
    endcase
  endtask
