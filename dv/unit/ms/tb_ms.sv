// Unit testbench of the min-sum decoder
`timescale 1ns / 1ps
`include "mnf_defs.vh"

module tb_ms;

  import "DPI-C" function int mnf_ms_model_init(input int seed);
  import "DPI-C" function int mnf_ms_model_build(
    input int  slot,
    input real rber,
    input int  table_mode,
    input int  crc_fault
  );
  import "DPI-C" function int mnf_ms_model_table(input int slot);
  import "DPI-C" function void mnf_ms_model_word(
    input int slot,
    input int word,
    output bit [`MNF_WORD_W-1:0] data
  );
  import "DPI-C" function void mnf_ms_model_decode(
    input int slot,
    input int max_iter,
    input int norm,
    input int crc_en,
    output int pass,
    output int synz,
    output int iter,
    output int flips,
    output int crcok
  );
  import "DPI-C" function void mnf_ms_model_decided(
    input int slot,
    input int word,
    output bit [`MNF_WORD_W-1:0] data
  );
  import "DPI-C" function int mnf_ms_model_corrected(input int slot);
  import "DPI-C" function int mnf_ms_model_open(input string path);
  import "DPI-C" function real mnf_ms_model_case_rber();
  import "DPI-C" function int mnf_ms_model_take(input int slot, input int number);
  import "DPI-C" function void mnf_ms_model_sent(
    input int slot,
    input int word,
    output bit [`MNF_WORD_W-1:0] data
  );

  localparam int WORDS = 144;
  localparam int INFO_WORDS = 132;
  localparam int SOFT_WORDS = 3 * WORDS;
  localparam int BUFFER_WORDS = 1 << `MNF_BADDR_W;
  localparam int MAX_REPORTS = 20;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int ITER_LIMIT = 20;
  localparam int DEFAULT_NORM = 12;
  localparam int TARGET_CYCLES = 11600;

  typedef struct {
    int     number;
    int     addr;
    bit     crc;
    bit [3:0] id;
    int     max_iter;
    int     norm;
    int     table_bits;
    int     bit_errors;
    int     crc_fault;
    int     pass;
    int     synz;
    int     iter;
    int     flips;
    int     crcok;
    bit     corrected;
    int     reads;
    int     written;
    int     mismatches;
    bit     from_case;
    longint accepted;
  } job_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Design ports
  logic                    dj_valid = 1'b0;
  logic                    dj_ready;
  logic [   `MNF_DJ_W-1:0] dj_data = '0;
  logic                    dr_valid;
  logic                    dr_ready = 1'b0;
  logic [   `MNF_DR_W-1:0] dr_data;
  logic                    req_valid;
  logic                    req_ready = 1'b0;
  logic                    req_we;
  logic [`MNF_BADDR_W-1:0] req_addr;
  logic [ `MNF_WORD_W-1:0] req_wdata;
  logic                    rsp_valid = 1'b0;
  logic [ `MNF_WORD_W-1:0] rsp_data = '0;
  logic [             4:0] cfg_max_iter = 5'(ITER_LIMIT);
  logic [             3:0] cfg_norm = 4'(DEFAULT_NORM);
  logic [            23:0] cfg_llr = '0;

  mnf_ms u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .dj_valid    (dj_valid),
      .dj_ready    (dj_ready),
      .dj_data     (dj_data),
      .dr_valid    (dr_valid),
      .dr_ready    (dr_ready),
      .dr_data     (dr_data),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_we      (req_we),
      .req_addr    (req_addr),
      .req_wdata   (req_wdata),
      .rsp_valid   (rsp_valid),
      .rsp_data    (rsp_data),
      .cfg_max_iter(cfg_max_iter),
      .cfg_norm    (cfg_norm),
      .cfg_llr     (cfg_llr)
  );

  // Testbench state
  logic [`MNF_WORD_W-1:0] buffer[BUFFER_WORDS];
  bit read_seen[SOFT_WORDS];
  bit write_seen[INFO_WORDS];
  job_t pending[$];
  job_t inflight[$];

  int grant_pct = 100;
  int dr_ready_pct = 100;
  int reset_left = 0;
  bit expect_accept = 1'b0;

  longint cycle = 0;
  int idle_cycles = 0;
  int job_count = 0;
  int next_id = 0;
  int passed = 0;
  int failed = 0;
  int reports = 0;
  int lost = 0;
  bit budget_missed = 1'b0;

  // Cover points
  int cover_early_stop = 0;
  int cover_limit_fail = 0;
  int cover_limit_zero = 0;
  int cover_miscorrection = 0;
  int cover_crc_off = 0;
  int cover_saturated = 0;
  int cover_reset_load = 0;
  int cover_reset_decode = 0;
  int cover_reset_writeback = 0;
  int cover_clamped = 0;

  // Phase statistics
  int phase_jobs = 0;
  int phase_fails = 0;
  int phase_frame_errors = 0;
  int phase_mismatches = 0;
  int phase_miscorrections = 0;
  longint phase_iter = 0;
  longint phase_errors = 0;
  longint phase_cycles = 0;
  longint phase_fail_cycles = 0;

  // Read pipeline of the buffer model
  logic [`MNF_BUF_RD_LAT-2:0] rd_pipe_valid = '0;
  logic [`MNF_WORD_W-1:0] rd_pipe_data[`MNF_BUF_RD_LAT-1];

  function automatic logic [`MNF_WORD_W-1:0] random_word();
    logic [`MNF_WORD_W-1:0] word;
    for (int i = 0; i < `MNF_WORD_W / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void report(string text);
    if (reports < MAX_REPORTS) $display("[%0d] MISMATCH %s", cycle, text);
    else if (reports == MAX_REPORTS) $display("[%0d] further mismatches not shown", cycle);
    reports++;
  endfunction

  function automatic void score(bit ok, string text);
    if (ok) passed++;
    else begin
      failed++;
      report(text);
    end
  endfunction

  // Result checks
  function automatic void check_result(ref job_t job, input logic [`MNF_DR_W-1:0] result);
    bit [`MNF_WORD_W-1:0] expected;
    int pass = int'(result[`MNF_DR_PASS]);
    int synz = int'(result[`MNF_DR_SYNZ]);
    int iter = int'(result[`MNF_DR_ITER]);
    int flips = int'(result[`MNF_DR_FLIPS]);
    int crcok = int'(result[`MNF_DR_CRCOK]);
    string where = $sformatf("job %0d (bit errors %0d, CRC %0d, CRC faults %0d, max_iter %0d, norm %0d, table %06x)",
                             job.number, job.bit_errors, job.crc, job.crc_fault, job.max_iter,
                             job.norm, job.table_bits);

    if (result[`MNF_DR_ID] != job.id) begin
      report($sformatf("%s: ID expected %0d, seen %0d", where, job.id, result[`MNF_DR_ID]));
      job.mismatches++;
    end
    if (pass != job.pass || synz != job.synz || iter != job.iter || flips != job.flips ||
        crcok != job.crcok) begin
      report($sformatf(
             "%s: expected PASS %0d SYNZ %0d ITER %0d FLIPS %0d CRCOK %02x, seen PASS %0d SYNZ %0d ITER %0d FLIPS %0d CRCOK %02x",
             where, job.pass, job.synz, job.iter, job.flips, job.crcok, pass, synz, iter, flips,
             crcok));
      job.mismatches++;
    end

    // Rules of the result that hold whatever the model says
    if ((pass != 0 && synz == 0) || (pass != 0 && crcok != 'hff) || (!job.crc && crcok != 'hff) ||
        iter > job.max_iter || iter > ITER_LIMIT || (job.crc && job.crc_fault > 0 && pass != 0) ||
        result[`MNF_DR_RSVD] != 0) begin
      report($sformatf("%s: result breaks a decode rule (PASS %0d SYNZ %0d ITER %0d CRCOK %02x)",
                       where, pass, synz, iter, crcok));
      job.mismatches++;
    end

    if (job.written != INFO_WORDS || job.reads != SOFT_WORDS) begin
      report($sformatf("%s: result after %0d reads and %0d writes", where, job.reads,
                       job.written));
      job.mismatches++;
    end

    // Buffer after write-back, reads 1 and 2 untouched
    for (int w = 0; w < SOFT_WORDS; w++) begin
      if (w < INFO_WORDS) mnf_ms_model_decided(0, w, expected);
      else mnf_ms_model_word(0, w, expected);
      if (buffer[job.addr+w] !== expected) begin
        report($sformatf("%s: buffer word %0d differs after the result", where, w));
        job.mismatches++;
        break;
      end
    end

    score(job.mismatches == 0, $sformatf("%s failed", where));

    // Frame error of the design: no zero syndrome, or information not as sent
    if (job.from_case) begin
      automatic bit frame_ok = (synz == 1);
      for (int w = 0; w < INFO_WORDS && frame_ok; w++) begin
        mnf_ms_model_sent(0, w, expected);
        if (buffer[job.addr+w] !== expected) frame_ok = 1'b0;
      end
      if (!frame_ok) phase_frame_errors++;
      if (job.mismatches != 0) phase_mismatches++;
    end

    if (synz == 1 && iter < job.max_iter) cover_early_stop++;
    if (synz == 0 && iter == job.max_iter && job.max_iter > 0) cover_limit_fail++;
    if (job.max_iter == 0 && job.bit_errors > 0) cover_limit_zero++;
    if (job.crc && synz == 1 && pass == 0) cover_miscorrection++;
    if (!job.crc && job.crc_fault > 0 && synz == 1) cover_crc_off++;
    if (flips == 4095) cover_saturated++;

    phase_jobs++;
    phase_iter += longint'(iter);
    phase_errors += longint'(job.bit_errors);
    phase_cycles += cycle - job.accepted;
    if (pass == 0) begin
      phase_fails++;
      phase_fail_cycles += cycle - job.accepted;
    end
    if (pass == 1 && !job.corrected) phase_miscorrections++;
  endfunction

  // Buffer model, job driver and monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      if (dj_ready || dr_valid || req_valid) score(1'b0, "port active while rst_n is low");
      rd_pipe_valid <= '0;
      rsp_valid <= 1'b0;
      if (inflight.size() > 0) begin
        score(inflight[0].mismatches == 0, $sformatf("job %0d: traffic before the reset was wrong",
                                                     inflight[0].number));
        if (inflight[0].reads < SOFT_WORDS) cover_reset_load++;
        else if (inflight[0].written > 0) cover_reset_writeback++;
        else cover_reset_decode++;
        lost += inflight.size();
        inflight.delete();
      end
      expect_accept = 1'b0;
    end else begin
      if (dr_valid) begin
        if (inflight.size() == 0) begin
          score(1'b0, "dr_valid with no job inside");
        end else if (inflight[0].written != INFO_WORDS && inflight[0].mismatches == 0) begin
          report($sformatf("job %0d: dr_valid before its last write was granted",
                           inflight[0].number));
          inflight[0].mismatches++;
        end
      end
      if (dr_valid && dr_ready && inflight.size() > 0) begin
        automatic job_t job = inflight.pop_front();
        check_result(job, dr_data);
        idle_cycles = 0;
      end

      // Buffer port
      rsp_valid <= rd_pipe_valid[`MNF_BUF_RD_LAT-2];
      rsp_data <= rd_pipe_valid[`MNF_BUF_RD_LAT-2] ? rd_pipe_data[`MNF_BUF_RD_LAT-2] : random_word();
      for (int i = `MNF_BUF_RD_LAT - 2; i > 0; i--) begin
        rd_pipe_valid[i] <= rd_pipe_valid[i-1];
        rd_pipe_data[i]  <= rd_pipe_data[i-1];
      end
      rd_pipe_valid[0] <= req_valid && req_ready && !req_we;
      rd_pipe_data[0]  <= buffer[req_addr];
      if (req_valid && req_ready) begin
        if (inflight.size() == 0) begin
          score(1'b0, $sformatf("buffer request at %0d with no job inside", req_addr));
        end else if (!req_we) begin
          // The load order is free, but every soft word is read exactly once
          automatic int offset = int'(req_addr) - inflight[0].addr;
          if (inflight[0].reads >= SOFT_WORDS || offset < 0 || offset >= SOFT_WORDS ||
              read_seen[offset]) begin
            report($sformatf("job %0d: read %0d of address %0d, outside the job or read twice",
                             inflight[0].number, inflight[0].reads, req_addr));
            inflight[0].mismatches++;
          end else begin
            read_seen[offset] = 1'b1;
          end
          inflight[0].reads++;
        end else begin
          // Writes follow the write-back order, so each information word is
          // written exactly once, in any order
          automatic bit [`MNF_WORD_W-1:0] expected = '0;
          automatic int word = int'(req_addr) - inflight[0].addr;
          automatic bit in_range = word >= 0 && word < INFO_WORDS;
          if (in_range) mnf_ms_model_decided(0, word, expected);
          if (!in_range || write_seen[in_range ? word : 0] || req_wdata !== expected ||
              inflight[0].reads != SOFT_WORDS) begin
            report($sformatf("job %0d: write %0d to address %0d (word %0d), %s, data %s",
                             inflight[0].number, inflight[0].written, req_addr, word,
                             in_range ? (write_seen[word] ? "written before" : "first write") :
                             "outside the information words",
                             req_wdata === expected ? "equal" : "differs"));
            inflight[0].mismatches++;
          end
          if (in_range) write_seen[word] = 1'b1;
          inflight[0].written++;
          buffer[req_addr] <= req_wdata;
        end
      end

      // Job port
      if (expect_accept) begin
        score(dj_valid && dj_ready, "job not accepted in the first cycle after reset");
        expect_accept = 1'b0;
      end
      if (dj_valid && dj_ready) begin
        automatic job_t job = pending.pop_front();
        job.accepted = cycle;
        foreach (read_seen[w]) read_seen[w] = 1'b0;
        foreach (write_seen[w]) write_seen[w] = 1'b0;
        inflight.push_back(job);
        if (inflight.size() > 1) score(1'b0, "job accepted with a job inside");
      end
    end

    // Next cycle's drive
    if (reset_left > 0) begin
      rst_n <= 1'b0;
      dj_valid <= 1'b0;
      reset_left--;
    end else begin
      automatic bit offer = pending.size() > 0 && inflight.size() == 0;
      if (!rst_n && offer) expect_accept = 1'b1;
      rst_n <= 1'b1;
      if (!dj_valid || dj_ready || !rst_n) begin
        dj_valid <= offer;
        if (offer) begin
          dj_data <= '0;
          dj_data[`MNF_DJ_ADDR] <= `MNF_BADDR_W'(pending[0].addr);
          dj_data[`MNF_DJ_CRC] <= pending[0].crc;
          dj_data[`MNF_DJ_ID] <= pending[0].id;
          cfg_llr <= 24'(pending[0].table_bits);
          cfg_norm <= 4'(pending[0].norm);
          cfg_max_iter <= pending[0].max_iter > ITER_LIMIT ? 5'(31) : 5'(pending[0].max_iter);
        end else begin
          dj_data <= `MNF_DJ_W'($urandom);
        end
      end else if (dj_valid && !dj_ready && chance(20)) begin
        // Registers may change while a job waits, they count only when taken
        cfg_llr <= 24'(pending[0].table_bits);
      end
    end
    req_ready <= chance(grant_pct);
    dr_ready <= chance(dr_ready_pct);

    // Watchdog
    if (inflight.size() > 0 || pending.size() > 0) idle_cycles++;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $display("[%0d] watchdog: no result for %0d cycles, %0d jobs inside, %0d waiting", cycle,
               idle_cycles, inflight.size(), pending.size());
      $display("FAIL ms_watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "decoder hung");
    end
    cycle++;
  end

  // One job: build, predict, place in the buffer and wait for the result. A
  // max_iter above 20 is driven as 31 and predicted as 20.
  task automatic run_job(real rber, int table_mode = 0, bit crc = 1'b1, int crc_fault = 0,
                         int max_iter = ITER_LIMIT, int norm = DEFAULT_NORM, int addr = -1,
                         int case_number = -1);
    job_t job;
    bit [`MNF_WORD_W-1:0] word;

    job.number = job_count++;
    job.addr = addr >= 0 ? addr : (chance(50) ? int'(`MNF_REG_SOFT_BASE) :
                                   int'($urandom_range(0, BUFFER_WORDS - SOFT_WORDS)));
    job.crc = crc;
    job.id = 4'(next_id++);
    job.max_iter = max_iter;
    job.norm = norm;
    job.crc_fault = crc_fault;
    job.from_case = case_number >= 0;
    job.bit_errors = job.from_case ? mnf_ms_model_take(0, case_number) :
        mnf_ms_model_build(0, rber, table_mode, crc_fault);
    if (job.bit_errors < 0) $fatal(1, "model could not build a codeword");
    job.table_bits = mnf_ms_model_table(0);
    if (max_iter > ITER_LIMIT) begin
      job.max_iter = ITER_LIMIT;
      cover_clamped++;
    end
    mnf_ms_model_decode(0, job.max_iter, norm, int'(crc), job.pass, job.synz, job.iter,
                        job.flips, job.crcok);
    if (max_iter > ITER_LIMIT) job.max_iter = 31;
    job.corrected = mnf_ms_model_corrected(0) != 0;
    job.reads = 0;
    job.written = 0;
    job.mismatches = 0;

    for (int w = 0; w < SOFT_WORDS; w++) begin
      mnf_ms_model_word(0, w, word);
      buffer[job.addr+w] = word;
    end
    pending.push_back(job);
    while (pending.size() > 0 || inflight.size() > 0) @(negedge clk);
  endtask

  task automatic start_phase();
    phase_jobs = 0;
    phase_fails = 0;
    phase_frame_errors = 0;
    phase_mismatches = 0;
    phase_miscorrections = 0;
    phase_iter = 0;
    phase_errors = 0;
    phase_cycles = 0;
    phase_fail_cycles = 0;
  endtask

  function automatic void phase_report(string name);
    $display("%s: %0d codewords, %.1f bit errors, mean ITER %.2f, %0d frame errors (FER %.3f), %0d miscorrected, %.0f cycles per decode, %.0f per failed decode",
             name, phase_jobs, real'(phase_errors) / phase_jobs, real'(phase_iter) / phase_jobs,
             phase_fails, real'(phase_fails) / phase_jobs, phase_miscorrections,
             real'(phase_cycles) / phase_jobs,
             phase_fails > 0 ? real'(phase_fail_cycles) / phase_fails : 0.0);
  endfunction

  // Reset while a job is in the given step: 0 load, 1 decode, 2 write-back
  task automatic reset_during(int step);
    job_t job;
    bit [`MNF_WORD_W-1:0] word;

    job.number = job_count++;
    job.addr = int'(`MNF_REG_SOFT_BASE);
    job.crc = 1'b1;
    job.id = 4'(next_id++);
    job.max_iter = ITER_LIMIT;
    job.norm = DEFAULT_NORM;
    job.crc_fault = 0;
    job.bit_errors = mnf_ms_model_build(0, 9e-3, 0, 0);
    job.table_bits = mnf_ms_model_table(0);
    mnf_ms_model_decode(0, job.max_iter, job.norm, 1, job.pass, job.synz, job.iter, job.flips,
                        job.crcok);
    job.reads = 0;
    job.written = 0;
    job.mismatches = 0;
    for (int w = 0; w < SOFT_WORDS; w++) begin
      mnf_ms_model_word(0, w, word);
      buffer[job.addr+w] = word;
    end
    pending.push_back(job);
    while (inflight.size() == 0) @(negedge clk);
    case (step)
      0: while (inflight.size() > 0 && inflight[0].reads < 100 + $urandom_range(0, 200)) @(negedge clk);
      1: begin
        while (inflight.size() > 0 && inflight[0].reads < SOFT_WORDS) @(negedge clk);
        repeat ($urandom_range(50, 2000)) @(negedge clk);
      end
      default: while (inflight.size() > 0 && inflight[0].written < 10 + $urandom_range(0, 100)) @(negedge clk);
    endcase
    @(negedge clk);
    reset_left = $urandom_range(1, 4);
    while (reset_left > 0 || !rst_n) @(negedge clk);
  endtask

  // Use case 4: every codeword of a set, each result checked against the
  // model and its frame error counted against the sent codeword
  task automatic run_cases(string path, int limit);
    int count = mnf_ms_model_open(path);
    real rber = mnf_ms_model_case_rber();

    if (count <= 0) begin
      $display("FAIL uc4 cannot read %s (%0d)", path, count);
      $fatal(1, "no codeword set");
    end
    if (limit > 0 && limit < count) count = limit;
    start_phase();
    for (int n = 0; n < count; n++) run_job(rber, 0, 1'b1, 0, ITER_LIMIT, DEFAULT_NORM, -1, n);
    $display("UC4 RBER %.2e: %0d codewords, %0d model mismatches, %.1f bit errors, mean ITER %.2f, %.0f cycles per decode, %0d frame errors, FER %.4f",
             rber, phase_jobs, phase_mismatches, real'(phase_errors) / phase_jobs,
             real'(phase_iter) / phase_jobs, real'(phase_cycles) / phase_jobs, phase_frame_errors,
             real'(phase_frame_errors) / phase_jobs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mnf_ms use case 4 run failed");
  endtask

  // Test sequence
  initial begin
    automatic int seed = 1;
    automatic int count = 40;
    automatic real rber_points[3] = '{6e-3, 9e-3, 1.1e-2};
    automatic string case_file;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("codewords=%d", count));
    if (mnf_ms_model_init(seed) != 0) $fatal(1, "model could not start");

    reset_left = 8;
    while (reset_left > 0 || !rst_n) @(negedge clk);

    if ($value$plusargs("uc4=%s", case_file)) begin
      run_cases(case_file, $test$plusargs("codewords=") ? count : 0);
      $finish;
    end

    // Directed codewords
    start_phase();
    run_job(0.0);
    run_job(0.0, 0, 1'b0);
    run_job(0.0, 2);
    run_job(0.0, 0, 1'b1, 1);
    run_job(0.0, 0, 1'b1, 8);
    run_job(4e-3, 0, 1'b1, 2);
    run_job(4e-3, 0, 1'b0, 2);
    run_job(6e-3, 0, 1'b1, 0, ITER_LIMIT, DEFAULT_NORM, BUFFER_WORDS - SOFT_WORDS);
    run_job(6e-3, 0, 1'b1, 0, ITER_LIMIT, 0);
    run_job(6e-3, 0, 1'b1, 0, ITER_LIMIT, 15);
    run_job(6e-3, 0, 1'b1, 0, ITER_LIMIT, 8);
    run_job(6e-3, 1);
    run_job(6e-3, 1);
    run_job(2e-3, 2);
    run_job(3e-2, 0, 1'b1, 0, 31);
    phase_report("directed");

    // Iteration limits
    for (int limit = 0; limit <= 3; limit++) begin
      run_job(0.0, 0, 1'b1, 0, limit);
      run_job(9e-3, 0, 1'b1, 0, limit);
      run_job(1.4e-2, 0, 1'b1, 0, limit);
    end
    run_job(1.6e-2, 0, 1'b1, 0, 7);
    $display("iteration limits: done");

    // Back-pressure on the buffer port and the result
    start_phase();
    for (int n = 0; n < 8; n++) begin
      grant_pct = $urandom_range(20, 90);
      dr_ready_pct = $urandom_range(10, 100);
      run_job(n % 2 != 0 ? 9e-3 : 5e-3, n % 4 == 3 ? 1 : 0, chance(80), chance(20) ? 1 : 0);
    end
    grant_pct = 100;
    dr_ready_pct = 100;
    phase_report("back-pressure");

    // Reset in every step, then a job in the first cycle after reset
    for (int step = 0; step < 3; step++) begin
      reset_during(step);
      run_job(6e-3);
    end
    $display("reset: %0d jobs lost in reset", lost);

    // Frame error rate and cycles per decode
    foreach (rber_points[p]) begin
      start_phase();
      for (int n = 0; n < count; n++) run_job(rber_points[p]);
      phase_report($sformatf("RBER %.1e", rber_points[p]));
    end

    // Budget of a 20-iteration decode
    start_phase();
    run_job(3e-2);
    run_job(3e-2);
    phase_report("20 iterations");
    if (real'(phase_cycles) / phase_jobs > real'(TARGET_CYCLES)) begin
      budget_missed = 1'b1;
      $display("FAIL ms_budget %.0f cycles per 20-iteration job, budget %0d",
               real'(phase_cycles) / phase_jobs, TARGET_CYCLES);
    end else begin
      passed++;
    end

    // Cover points
    $display("cover: early stop %0d, iteration limit failure %0d, max_iter 0 with errors %0d, max_iter above 20 %0d",
             cover_early_stop, cover_limit_fail, cover_limit_zero, cover_clamped);
    $display("cover: miscorrection %0d, bad CRC unchecked %0d, FLIPS saturated %0d",
             cover_miscorrection, cover_crc_off, cover_saturated);
    $display("cover: jobs lost in reset while loading %0d, decoding %0d, writing back %0d",
             cover_reset_load, cover_reset_decode, cover_reset_writeback);
    score(cover_early_stop > 0, "cover: early stop not hit");
    score(cover_limit_fail > 0, "cover: iteration limit failure not hit");
    score(cover_limit_zero > 0, "cover: max_iter 0 with errors not hit");
    score(cover_clamped > 0, "cover: max_iter above 20 not hit");
    score(cover_miscorrection > 0, "cover: miscorrection not hit");
    score(cover_crc_off > 0, "cover: bad CRC with checking off not hit");
    score(cover_reset_load > 0 && cover_reset_decode > 0 && cover_reset_writeback > 0,
          "cover: reset not hit in every step");

    if (failed != 0) $display("FAIL ms_model %0d checks failed", failed);
    $display("%0d passed, %0d failed", passed, failed + int'(budget_missed));
    if (failed != 0 || budget_missed) $fatal(1, "mnf_ms unit test failed");
    $finish;
  end

endmodule
