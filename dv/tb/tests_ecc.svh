// Decoder outcome tests at raw bit error rates, included into tb_top

  localparam bit [15:0] R_BF_MAX_ITER = 16'h0700;

  function automatic nfc_cmd make_ecc_read(int ch, int tgt, int lunsel, int row);
    nfc_cmd cmd;
    bit [3:0] mask;
    mask = ($urandom % 10 < 7) ? 4'hf : 4'($urandom % 15 + 1);
    cmd = make_read(ch, tgt, lunsel, row, mask);
    cmd.flags[FLAG_NO_CRC] = ($urandom % 8 == 0);
    cmd.flags[FLAG_NO_RCV] = $urandom % 2;
    return cmd;
  endfunction

  // Pages read back at a raw bit error rate. Recovery is off, so the first
  // decode decides, and every codeword's outcome, data and the command's
  // highest iteration count come from the decoder model.
  task automatic test_ecc_random(real rber);
    int count;
    int weak_pages;
    bit [31:0] max_iter;
    fw.rr_ctrl = 32'h0;
    mnf_nand_pkg::set_rber(rber);
    bring_up();
    max_iter = ($urandom % 3 == 0) ? 32'(4 + $urandom % 12) : 32'd20;
    fw.write_reg(R_BF_MAX_ITER, max_iter);
    model.bf_max_iter = int'(max_iter);
    axi_config::set_stress(85, 8, 120);
    count = 8 * scale;
    weak_pages = 0;

    // Preloaded pages, a few of them weak
    for (int i = 0; i < count; i++) begin
      int ch;
      int tgt;
      int lunsel;
      int row;
      spread_lun(i * 5 + 1, ch, tgt, lunsel);
      row = ((24 + i) << 8) | int'($urandom % 256);
      void'(model.preload(ch, tgt, lunsel, row));
      if ($urandom % 5 == 0) begin
        mnf_nand_pkg::set_page_rber_scale(ch, tgt, lunsel, 20'(row), 2.0 + real'($urandom % 4));
        weak_pages++;
      end
      fw.post(make_ecc_read(ch, tgt, lunsel, row));
    end

    // Erased pages
    for (int i = 0; i < 2; i++) fw.post(make_ecc_read(i, 7, 1, 20'h3ff00 + i));
    fw.doorbell(0);

    // Pages programmed through the design, read behind their programs
    for (int i = 0; i < count / 2; i++) begin
      int ch;
      int tgt;
      int lunsel;
      nfc_cmd write_cmd;
      nfc_cmd read;
      spread_lun(i * 3 + 2, ch, tgt, lunsel);
      write_cmd = make_program(ch, tgt, lunsel, ((64 + i) << 8) | int'($urandom % 256));
      fw.post(write_cmd);
      read = make_ecc_read(ch, tgt, lunsel, write_cmd.row);
      read.ring = 1;
      fw.post(read);
    end
    fw.doorbell(1);
    fw.wait_idle(2_000_000);

    $display("ecc: RBER %g, BF_MAX_ITER %0d, %0d weak pages, %0d codewords decoded by the model, %0d of them failing",
             rber, max_iter, weak_pages, model.decoded_codewords, model.failed_codewords);
    $display("ecc: %0d ITER checks with %0d mismatches, %0d outcome or data mismatches, %0d reads left open",
             sb.iter_checks, sb.iter_errors, sb.outcome_errors, model.inexact_reads);
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(model.decoded_codewords > 0, "no codeword was decoded by the model");
  endtask

  function automatic bit ecc_defaults(string name);
    case (name)
      "ecc_rber_1e3", "ecc_rber_2e3": begin
        use_ddr = 1;
        scale = 2;
        max_cycles = 1_500_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic ecc_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "ecc_rber_1e3": test_ecc_random(1e-3);
      "ecc_rber_2e3": test_ecc_random(2e-3);
      default: found = 1'b0;
    endcase
  endtask
