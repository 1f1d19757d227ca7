// Bus activity and idle causes per channel, and stripe context lifetimes
`include "mnf_seq_lun.vh"

  // Bus classes
  localparam int PERF_PROG = 0;
  localparam int PERF_READ = 1;
  localparam int PERF_CMD = 2;
  localparam int PERF_POLL = 3;
  localparam int PERF_IDLE = 4;
  localparam int PERF_CLASSES = 5;

  // Idle causes, nearest to the bus first. An idle cycle goes to the first
  // cause that any LUN of the channel shows.
  localparam int CAUSE_PHASE = 0;
  localparam int CAUSE_UNITS = 1;
  localparam int CAUSE_CHAIN = 2;
  localparam int CAUSE_NEXT = 3;
  localparam int CAUSE_XCTX = 4;
  localparam int CAUSE_STAGE_UNITS = 5;
  localparam int CAUSE_STAGING = 6;
  localparam int CAUSE_SLOT = 7;
  localparam int CAUSE_PAIR = 8;
  localparam int CAUSE_TIMER = 9;
  localparam int CAUSE_BUSY = 10;
  localparam int CAUSE_HELD = 11;
  localparam int CAUSE_FW = 12;
  localparam int CAUSES = 13;

  // Opcodes counted per channel
  localparam int PERF_OPS = 9;

  // Bus phases by what they do for a read, charged with the engine cycles
  // between their first item and their end marker
  localparam int PH_READ_CMD = 0;
  localparam int PH_CACHE = 1;
  localparam int PH_READ_POLL = 2;
  localparam int PH_OUT_CMD = 3;
  localparam int PH_CHANGE = 4;
  localparam int PH_OUT = 5;
  localparam int PH_SUSPEND = 6;
  localparam int PH_SUSPEND_POLL = 7;
  localparam int PH_RESUME = 8;
  localparam int PH_RESUMED_POLL = 9;
  localparam int PH_WRITE_POLL = 10;
  localparam int PH_OTHER = 11;
  localparam int PH_CLASSES = 12;

  // Suspend conditions that were false while a host read waited in sched
  // behind a write on its LUN. Every false condition of a cycle is counted,
  // so the causes of one read can add up to more than its wait.
  localparam int WAIT_OFF = 0;
  localparam int WAIT_MIN_TIME = 1;
  localparam int WAIT_MAX_COUNT = 2;
  localparam int WAIT_CACHE = 3;
  localparam int WAIT_BEHIND = 4;
  localparam int WAIT_STAGED = 5;
  localparam int WAIT_BARRIER = 6;
  localparam int WAIT_HELD = 7;
  localparam int WAIT_READS = 8;
  localparam int WAIT_AGED_QUEUED = 9;
  localparam int WAIT_TRANSIT = 10;
  localparam int WAIT_ELIGIBLE = 11;
  localparam int WAIT_SEQ = 12;
  localparam int WAIT_CAUSES = 13;

  // Member phases, from the staging job to seq
  localparam int MEMBER_QUEUE = 0;
  localparam int MEMBER_UNITS = 1;
  localparam int MEMBER_STAGING = 2;
  localparam int MEMBER_SLOT = 3;
  localparam int MEMBER_PHASES = 4;

  class perf_epoch;
    longint first_token = -1;
    longint prev_release = -1;
    int members;
    longint accumulated[$];
    longint parity_staging = -1;
    longint parity_staged = -1;
    longint released = -1;
    real member_sum[MEMBER_PHASES];
    int member_count;
  endclass

  // One member program on its way through sched and the stager
  class perf_member;
    int context_index;
    longint token = -1;
    longint job = -1;
    longint granted = -1;
    longint staged = -1;
  endclass

  // One host read from its token to its completion. Recovery reads of it
  // run as records of their own with no command.
  class perf_read;
    nfc_cmd cmd;
    int lun;
    longint token = -1;
    longint lop = -1;
    longint command = -1;
    longint status = -1;
    longint out_first = -1;
    longint out_last = -1;
    int left;
    int suspends;
    int polls;
    int recoveries;
    bit write_ahead;
    bit suspended_ahead;
    longint latency;
    longint write_wait;
    longint causes[WAIT_CAUSES];
  endclass

  // One granted phase until the engine reaches its end marker
  class perf_phase;
    int lun;
    int kind;
    longint unsigned cycles;
    longint unsigned beats;
    perf_read read;
  endclass

  class perf_monitor;
    string label;
    bit armed;
    bit reported;
    longint unsigned window_begin;
    longint unsigned window_end;
    longint unsigned bus[8][PERF_CLASSES];
    longint unsigned idle[8][CAUSES];
    longint unsigned opcodes[8][PERF_OPS];
    longint unsigned pin_bus[8][PERF_CLASSES];
    longint unsigned pin_idle[8][CAUSES];
    longint unsigned plane_groups[8][5];
    longint unsigned user_bytes;
    int user_commands;
    string wait_note;
    perf_epoch open_epoch[8];
    perf_epoch done_epochs[8][$];
    longint last_release[8];
    int acc_context[int];
    int parity_context[int];
    perf_member members[int];
    longint unsigned phase_cycles[PH_CLASSES];
    longint unsigned phase_count[PH_CLASSES];
    longint unsigned data_beats;
    int window_reads;
    perf_read reads[$];

    function new();
      armed = 0;
      reported = 0;
      window_begin = 0;
      window_end = 0;
      user_bytes = 0;
      user_commands = 0;
      wait_note = "";
      for (int x = 0; x < 8; x++) begin
        open_epoch[x] = new();
        last_release[x] = -1;
      end
    endfunction

    // The report comes out by itself when the window ends, or at the
    // watchdog if the run stops first
    function void start(string name, longint unsigned first_cycle, longint unsigned end_cycle);
      label = name;
      window_begin = first_cycle;
      window_end = end_cycle;
      armed = 1;
      reported = 0;
    endfunction

    function bit in_window(longint unsigned now);
      return armed && now >= window_begin && now < window_end;
    endfunction

    // User data of a command the firmware model has taken off its list
    function void add_user(longint unsigned bytes, longint unsigned done_cycle);
      if (done_cycle < window_begin || done_cycle >= window_end) return;
      user_bytes += bytes;
      user_commands++;
    endfunction

    // Context events

    function void member_token(int tag, int context_index, longint now);
      perf_member member;
      member = new();
      member.context_index = context_index;
      member.token = now;
      members[tag] = member;
      if (open_epoch[context_index].first_token < 0) begin
        open_epoch[context_index].first_token = now;
        open_epoch[context_index].prev_release = last_release[context_index];
      end
      open_epoch[context_index].members++;
    endfunction

    function void xor_job(int tag, int context_index, bit [1:0] mode);
      if (mode == `MNF_XMODE_ACC) acc_context[tag] = context_index;
    endfunction

    function void xor_done(int tag, longint now);
      if (!acc_context.exists(tag)) return;
      open_epoch[acc_context[tag]].accumulated.push_back(now);
      acc_context.delete(tag);
    endfunction

    function void parity_token(int tag, int context_index);
      parity_context[tag] = context_index;
    endfunction

    function void staging_job(int tag, longint now);
      if (members.exists(tag)) members[tag].job = now;
      if (parity_context.exists(tag)) open_epoch[parity_context[tag]].parity_staging = now;
    endfunction

    function void units_granted(int tag, longint now);
      if (members.exists(tag)) members[tag].granted = now;
    endfunction

    // A member leaves the view when its program goes to seq
    function void member_sent(int tag, longint now);
      perf_member member;
      perf_epoch epoch;
      if (!members.exists(tag)) return;
      member = members[tag];
      members.delete(tag);
      if (member.job < 0 || member.granted < 0 || member.staged < 0) return;
      epoch = open_epoch[member.context_index];
      epoch.member_sum[MEMBER_QUEUE] += real'(member.job - member.token) * 2.5e-3;
      epoch.member_sum[MEMBER_UNITS] += real'(member.granted - member.job) * 2.5e-3;
      epoch.member_sum[MEMBER_STAGING] += real'(member.staged - member.granted) * 2.5e-3;
      epoch.member_sum[MEMBER_SLOT] += real'(now - member.staged) * 2.5e-3;
      epoch.member_count++;
    endfunction

    function void staging_done(int tag, longint now);
      if (members.exists(tag)) members[tag].staged = now;
      if (!parity_context.exists(tag)) return;
      open_epoch[parity_context[tag]].parity_staged = now;
      parity_context.delete(tag);
    endfunction

    function void release_context(int context_index, longint now);
      perf_epoch epoch;
      epoch = open_epoch[context_index];
      epoch.released = now;
      if (epoch.first_token >= 0) done_epochs[context_index].push_back(epoch);
      open_epoch[context_index] = new();
      last_release[context_index] = now;
    endfunction

    // Report

    function automatic string percent(longint unsigned part, longint unsigned whole);
      return $sformatf("%5.1f", whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole));
    endfunction

    // Figures over the window up to last_cycle, which is the window end
    // unless the run stopped first
    function void report(longint unsigned last_cycle, string reason, bit groups);
      longint unsigned cycles;
      real seconds;
      if (last_cycle > window_end) last_cycle = window_end;
      cycles = last_cycle > window_begin ? last_cycle - window_begin : 0;
      seconds = real'(cycles) * 2.5e-9;
      reported = 1;
      $display("%s breakdown %s, over cycles %0d to %0d (%0d of the %0d planned)", label, reason, window_begin,
               last_cycle, cycles, window_end - window_begin);
      $display("%s monitor user throughput %.2f GB/s from %0d commands that the firmware model took off its lists",
               label, seconds == 0.0 ? 0.0 : real'(user_bytes) / seconds / 1.0e9, user_commands);
      report_bus(cycles);
      report_pins(cycles);
      report_phases();
      if (groups) report_groups();
    endfunction

    // Bus time per read of the window, by the kind of phase, in ns
    function void report_phases();
      string names[PH_CLASSES] = '{"read command", "cache commands", "read polls", "output command",
                                   "change column", "data output beside its beats", "suspend command",
                                   "polls until suspended", "resume command", "polls of resumed operations",
                                   "polls of other programs and erases", "other phases"};
      real per_read[PH_CLASSES];
      real read_own;
      real with_suspend;
      if (window_reads == 0) begin
        $display("%s bus time per read: no read reached seq in the window", label);
        return;
      end
      for (int k = 0; k < PH_CLASSES; k++) per_read[k] = 2.5 * real'(phase_cycles[k]) / real'(window_reads);
      read_own = 0.0;
      for (int k = PH_READ_CMD; k <= PH_OUT; k++) read_own += per_read[k];
      with_suspend = read_own + per_read[PH_SUSPEND] + per_read[PH_SUSPEND_POLL] + per_read[PH_RESUME];
      $display("%s bus time per read over %0d reads that reached seq in the window, engine cycles only:",
               label, window_reads);
      for (int k = 0; k < PH_CLASSES; k++)
        $display("%s   %-36s %7.1f ns, %5.2f phases per read", label, names[k], per_read[k],
                 real'(phase_count[k]) / real'(window_reads));
      $display("%s   read phases beside the data %.1f ns, with suspend and resume %.1f ns, data %.1f ns",
               label, read_own, with_suspend, 2.5 * real'(data_beats) / real'(window_reads));
    endfunction

    // Where the slowest 1 % of the window's host reads spent their time, in
    // us. Printed at the end of the run, once the reads have completed.
    function void report_reads();
      perf_read done[$];
      int slowest;
      real sums[2][8];
      if (reads.size() == 0) return;
      foreach (reads[i]) begin
        perf_read read;
        read = reads[i];
        if (read.cmd == null || read.cmd.done_cycle == 0) continue;
        if (read.cmd.submit_cycle < window_begin || read.cmd.submit_cycle >= window_end) continue;
        if (read.lop < 0 || read.command < 0 || read.status < 0 || read.out_first < 0 || read.out_last < 0)
          continue;
        read.latency = longint'(read.cmd.done_cycle - read.cmd.submit_cycle);
        done.push_back(read);
      end
      if (done.size() == 0) return;
      done.sort() with (item.latency);
      slowest = (done.size() + 99) / 100;
      for (int g = 0; g < 2; g++) for (int k = 0; k < 8; k++) sums[g][k] = 0.0;
      $display("%s read latency in us, from posting: fetch to sched, in sched, in seq before the command, tR and polls, units and bus, data output, decode to completion",
               label);
      foreach (done[i]) begin
        perf_read read;
        real parts[8];
        bit slow;
        read = done[i];
        slow = i >= done.size() - slowest;
        parts[0] = real'(read.token - longint'(read.cmd.submit_cycle)) * 2.5e-3;
        parts[1] = real'(read.lop - read.token) * 2.5e-3;
        parts[2] = real'(read.command - read.lop) * 2.5e-3;
        parts[3] = real'(read.status - read.command) * 2.5e-3;
        parts[4] = real'(read.out_first - read.status) * 2.5e-3;
        parts[5] = real'(read.out_last - read.out_first) * 2.5e-3;
        parts[6] = real'(longint'(read.cmd.done_cycle) - read.out_last) * 2.5e-3;
        parts[7] = real'(read.cmd.done_cycle - read.cmd.submit_cycle) * 2.5e-3;
        for (int k = 0; k < 8; k++) begin
          sums[0][k] += parts[k];
          if (slow) sums[1][k] += parts[k];
        end
        if (slow)
          $display("%s slow read causes: %0d cycles behind a write, by cause %p", label, read.write_wait,
                   read.causes);
        if (slow)
          $display("%s slow read %s: %.1f us = %.1f, %.1f, %.1f, %.1f, %.1f, %.1f, %.1f; %0d suspends of its LUN while in sched, %s at its token, %0d polls, %0d recovery reads",
                   label, read.cmd.describe(), parts[7], parts[0], parts[1], parts[2], parts[3], parts[4],
                   parts[5], parts[6], read.suspends,
                   read.suspended_ahead ? "LUN suspended" : read.write_ahead ? "program or erase running" : "LUN free",
                   read.polls, read.recoveries);
      end
      report_wait_causes(done, slowest);
      for (int g = 0; g < 2; g++)
        $display("%s read latency mean over %s: %.1f us = %.1f, %.1f, %.1f, %.1f, %.1f, %.1f, %.1f", label,
                 g == 0 ? $sformatf("all %0d reads", done.size()) : $sformatf("the slowest %0d", slowest),
                 sums[g][7] / (g == 0 ? done.size() : slowest), sums[g][0] / (g == 0 ? done.size() : slowest),
                 sums[g][1] / (g == 0 ? done.size() : slowest), sums[g][2] / (g == 0 ? done.size() : slowest),
                 sums[g][3] / (g == 0 ? done.size() : slowest), sums[g][4] / (g == 0 ? done.size() : slowest),
                 sums[g][5] / (g == 0 ? done.size() : slowest), sums[g][6] / (g == 0 ? done.size() : slowest));
    endfunction

    // Suspend conditions over the slowest reads, in us of their time in sched
    // behind a write, and how many of those reads saw each one false
    function void report_wait_causes(perf_read done[$], int slowest);
      string names[WAIT_CAUSES] = '{"suspend off", "minimum time not reached", "maximum count reached",
                                    "cache page", "page behind a cache page",
                                    "staged data in a unit", "barrier", "no issuable read (held)",
                                    "reads-per-suspend limit", "aged write queued ahead",
                                    "suspend or resume in flight", "all true, not picked",
                                    "write in seq, not yet on the die"};
      real sum[WAIT_CAUSES];
      int reads_with[WAIT_CAUSES];
      real wait_sum;
      wait_sum = 0.0;
      for (int k = 0; k < WAIT_CAUSES; k++) begin
        sum[k] = 0.0;
        reads_with[k] = 0;
      end
      for (int i = done.size() - slowest; i < done.size(); i++) begin
        wait_sum += real'(done[i].write_wait) * 2.5e-3;
        for (int k = 0; k < WAIT_CAUSES; k++) begin
          sum[k] += real'(done[i].causes[k]) * 2.5e-3;
          if (done[i].causes[k] != 0) reads_with[k]++;
        end
      end
      $display("%s slowest %0d reads: %.1f us in sched behind a write, mean %.1f us", label, slowest, wait_sum,
               wait_sum / slowest);
      for (int k = 0; k < WAIT_CAUSES; k++)
        $display("%s suspend blocked: %-34s %10.1f us, mean %7.1f us, %0d of %0d reads", label, names[k], sum[k],
                 sum[k] / slowest, reads_with[k], slowest);
    endfunction

    // The same classes from the die pins. A cycle is busy when CLE, ALE,
    // WE_n, RE_n or DQS shows bus activity, and a wait of the same target
    // that ends in a data or status transfer counts with that transfer.
    function void report_pins(longint unsigned cycles);
      longint unsigned total_bus[PERF_CLASSES];
      longint unsigned total_idle[CAUSES];
      $display("%s pins per channel, %% of the window: program data, read data, command and address, polls, idle",
               label);
      $display("%s pins idle by cause, %% of the window: phase, read units, chain follower, next member, XOR context, staging units, staging, stager slot, pair wait, seq timers, busy die, held in sched, firmware",
               label);
      for (int k = 0; k < PERF_CLASSES; k++) total_bus[k] = 0;
      for (int k = 0; k < CAUSES; k++) total_idle[k] = 0;
      for (int c = 0; c < 8; c++) begin
        for (int k = 0; k < PERF_CLASSES; k++) total_bus[k] += pin_bus[c][k];
        for (int k = 0; k < CAUSES; k++) total_idle[k] += pin_idle[c][k];
      end
      for (int c = 0; c <= 8; c++) begin
        string line;
        longint unsigned whole;
        whole = c < 8 ? cycles : 8 * cycles;
        line = $sformatf("%s pins %s", label, c < 8 ? $sformatf("ch%0d", c) : "all");
        for (int k = 0; k < PERF_CLASSES; k++) line = {line, " ", percent(c < 8 ? pin_bus[c][k] : total_bus[k], whole)};
        line = {line, " | idle"};
        for (int k = 0; k < CAUSES; k++) line = {line, " ", percent(c < 8 ? pin_idle[c][k] : total_idle[k], whole)};
        $display("%s", line);
      end
    endfunction

    function void report_bus(longint unsigned cycles);
      longint unsigned total_bus[PERF_CLASSES];
      longint unsigned total_idle[CAUSES];
      $display("%s bus per channel, %% of the window: program data, read data, command and address, polls, idle",
               label);
      $display("%s idle causes, %% of the window: phase, read units, chain follower, next member, XOR context, staging units, staging, stager slot, pair wait, seq timers, busy die, held in sched, firmware",
               label);
      for (int k = 0; k < PERF_CLASSES; k++) total_bus[k] = 0;
      for (int k = 0; k < CAUSES; k++) total_idle[k] = 0;
      for (int c = 0; c <= 8; c++) begin
        string line;
        longint unsigned row_bus[PERF_CLASSES];
        longint unsigned row_idle[CAUSES];
        for (int k = 0; k < PERF_CLASSES; k++) row_bus[k] = c < 8 ? bus[c][k] : total_bus[k] / 8;
        for (int k = 0; k < CAUSES; k++) row_idle[k] = c < 8 ? idle[c][k] : total_idle[k] / 8;
        line = $sformatf("%s %s bus", label, c < 8 ? $sformatf("ch%0d", c) : "all");
        for (int k = 0; k < PERF_CLASSES; k++) line = {line, " ", percent(row_bus[k], cycles)};
        line = {line, " | idle"};
        for (int k = 0; k < CAUSES; k++) line = {line, " ", percent(row_idle[k], cycles)};
        $display("%s", line);
        if (c < 8) begin
          for (int k = 0; k < PERF_CLASSES; k++) total_bus[k] += bus[c][k];
          for (int k = 0; k < CAUSES; k++) total_idle[k] += idle[c][k];
        end
      end
      for (int c = 0; c < 8; c++)
        $display("%s ch%0d opcodes in the window: %0d 30h, %0d 31h, %0d 3Fh, %0d 78h, %0d 06h, %0d 80h, %0d 10h, %0d 11h, %0d 15h; programs of 1 to 4 planes: %0d, %0d, %0d, %0d",
                 label, c, opcodes[c][0], opcodes[c][1], opcodes[c][2], opcodes[c][3], opcodes[c][4],
                 opcodes[c][5], opcodes[c][6], opcodes[c][7], opcodes[c][8], plane_groups[c][1],
                 plane_groups[c][2], plane_groups[c][3], plane_groups[c][4]);
    endfunction

    // A stripe group uses contexts 4k to 4k+3 at once. Its lifetime runs from
    // the release of the group before it in these contexts to the release of
    // its own last context, in microseconds.
    function void report_groups();
      int uses;
      real sums[6];
      int counted;
      real phase_total[MEMBER_PHASES];
      int phase_members;
      bit any;
      any = 0;
      for (int x = 0; x < 8; x++) if (done_epochs[x].size() != 0 || open_epoch[x].first_token >= 0) any = 1;
      if (!any) return;
      for (int k = 0; k < 6; k++) sums[k] = 0.0;
      for (int k = 0; k < MEMBER_PHASES; k++) phase_total[k] = 0.0;
      counted = 0;
      phase_members = 0;
      $display("%s stripe groups in us: contexts, use, members, firmware polling, member staging, wait for the last member, parity staging, parity data out, lifetime from first token",
               label);
      for (int half = 0; half < 2; half++) begin
        uses = done_epochs[4 * half].size();
        for (int x = 4 * half + 1; x < 4 * half + 4; x++)
          if (done_epochs[x].size() < uses) uses = done_epochs[x].size();
        for (int u = 0; u < uses; u++) begin
          longint first_token;
          longint prev_release;
          longint all_but_last;
          longint last_member;
          longint parity_start;
          longint parity_staged;
          longint released;
          int members;
          real parts[6];
          real phase_sum[MEMBER_PHASES];
          int sent;
          first_token = -1;
          prev_release = -1;
          all_but_last = -1;
          last_member = -1;
          parity_start = -1;
          parity_staged = -1;
          released = -1;
          members = 0;
          sent = 0;
          for (int k = 0; k < MEMBER_PHASES; k++) phase_sum[k] = 0.0;
          for (int x = 4 * half; x < 4 * half + 4; x++) begin
            perf_epoch epoch;
            int n;
            epoch = done_epochs[x][u];
            n = epoch.accumulated.size();
            if (first_token < 0 || epoch.first_token < first_token) first_token = epoch.first_token;
            if (epoch.prev_release > prev_release) prev_release = epoch.prev_release;
            if (n >= 2 && epoch.accumulated[n-2] > all_but_last) all_but_last = epoch.accumulated[n-2];
            if (n >= 1 && epoch.accumulated[n-1] > last_member) last_member = epoch.accumulated[n-1];
            if (epoch.parity_staging > parity_start) parity_start = epoch.parity_staging;
            if (epoch.parity_staged > parity_staged) parity_staged = epoch.parity_staged;
            if (epoch.released > released) released = epoch.released;
            members += epoch.members;
            for (int k = 0; k < MEMBER_PHASES; k++) phase_sum[k] += epoch.member_sum[k];
            sent += epoch.member_count;
          end
          if (parity_start < last_member) parity_start = last_member;
          if (all_but_last < first_token) all_but_last = first_token;
          parts[0] = prev_release < 0 ? 0.0 : real'(first_token - prev_release) * 2.5e-3;
          parts[1] = real'(all_but_last - first_token) * 2.5e-3;
          parts[2] = real'(last_member - all_but_last) * 2.5e-3;
          parts[3] = real'(parity_staged - parity_start) * 2.5e-3;
          parts[4] = real'(released - parity_staged) * 2.5e-3;
          parts[5] = real'(released - first_token) * 2.5e-3;
          $display("%s group %0d-%0d use %0d: %0d members, %s, %.1f, %.1f, %.1f, %.1f, lifetime %.1f", label,
                   4 * half, 4 * half + 3, u, members,
                   prev_release < 0 ? "first use" : $sformatf("%.1f", parts[0]), parts[1], parts[2], parts[3],
                   parts[4], parts[5]);
          if (sent != 0)
            $display("%s group %0d-%0d use %0d: %0d members to seq, mean us in sched queue %.1f, waiting for units %.1f, staging %.1f, staged in the sched slot %.1f",
                     label, 4 * half, 4 * half + 3, u, sent, phase_sum[MEMBER_QUEUE] / sent,
                     phase_sum[MEMBER_UNITS] / sent, phase_sum[MEMBER_STAGING] / sent, phase_sum[MEMBER_SLOT] / sent);
          for (int k = 0; k < MEMBER_PHASES; k++) phase_total[k] += phase_sum[k];
          phase_members += sent;
          if (prev_release >= 0) begin
            for (int k = 0; k < 6; k++) sums[k] += parts[k];
            counted++;
          end
        end
      end
      if (counted != 0)
        $display("%s stripe group mean over %0d reuses: polling %.1f, member staging %.1f, last member %.1f, parity staging %.1f, parity data out %.1f, lifetime %.1f us",
                 label, counted, sums[0] / counted, sums[1] / counted, sums[2] / counted, sums[3] / counted,
                 sums[4] / counted, sums[5] / counted);
      if (phase_members != 0)
        $display("%s member mean over %0d members of every reported group: sched queue %.1f, waiting for units %.1f, staging %.1f, staged in the sched slot %.1f us",
                 label, phase_members, phase_total[MEMBER_QUEUE] / phase_members,
                 phase_total[MEMBER_UNITS] / phase_members, phase_total[MEMBER_STAGING] / phase_members,
                 phase_total[MEMBER_SLOT] / phase_members);

      // Contexts still open
      for (int x = 0; x < 8; x++) begin
        perf_epoch epoch;
        epoch = open_epoch[x];
        if (epoch.first_token < 0) continue;
        $display("%s context %0d open since cycle %0d: %0d members fetched, %0d accumulated, parity staging %0d, parity staged %0d",
                 label, x, epoch.first_token, epoch.members, epoch.accumulated.size(), epoch.parity_staging,
                 epoch.parity_staged);
      end
    endfunction
  endclass

  perf_monitor perf;

  // Observed unit state. The monitor only reads these.
  logic [`MNF_LS_W-1:0] perf_ctx_state [8][16];
  logic [ 3:0] perf_if_state  [8];
  logic [15:0] perf_phase_req [8];
  logic [15:0] perf_unit_req  [8];
  logic [ 3:0] perf_slot_state[16];
  logic [ 2:0] perf_slot_chan [16];
  logic [ 8:0] perf_slot_tag  [16];
  logic        perf_slot_grant[16];
  logic [15:0] perf_ph_grant  [8];
  logic [`MNF_PH_W-1:0] perf_ph_params[8][16];
  logic        perf_done_valid[8];
  logic [ 4:0] perf_done_id   [8];
  logic        perf_ctx_read  [8][16];
  logic        perf_ctx_write [8][16];
  logic        perf_ctx_susp  [8][16];
  logic [ 1:0] perf_ctx_step  [8][16];

  for (genvar c = 0; c < 8; c++) begin : g_perf_chan
    assign perf_if_state[c]  = u_dut.g_chan[c].u_chan.u_if.state_reg;
    assign perf_phase_req[c] = u_dut.g_chan[c].u_chan.u_seq.ph_req;
    assign perf_unit_req[c]  = u_dut.g_chan[c].u_chan.u_seq.ua_req;
    assign perf_ph_grant[c]   = u_dut.g_chan[c].u_chan.u_seq.ph_grant;
    assign perf_done_valid[c] = u_dut.g_chan[c].u_chan.done_valid;
    assign perf_done_id[c]    = u_dut.g_chan[c].u_chan.done_id;
    for (genvar l = 0; l < 16; l++) begin : g_perf_lun
      assign perf_ctx_state[c][l] = u_dut.g_chan[c].u_chan.u_seq.g_lun[l].u_ctx.state_reg;
      assign perf_ph_params[c][l] = u_dut.g_chan[c].u_chan.u_seq.ph_params[l*`MNF_PH_W+:`MNF_PH_W];
      assign perf_ctx_read[c][l]  = u_dut.g_chan[c].u_chan.u_seq.g_lun[l].u_ctx.is_read;
      assign perf_ctx_write[c][l] = u_dut.g_chan[c].u_chan.u_seq.g_lun[l].u_ctx.is_prog ||
                                    u_dut.g_chan[c].u_chan.u_seq.g_lun[l].u_ctx.is_erase;
      assign perf_ctx_susp[c][l]  = u_dut.g_chan[c].u_chan.u_seq.g_lun[l].u_ctx.suspended;
      assign perf_ctx_step[c][l]  = u_dut.g_chan[c].u_chan.u_seq.g_lun[l].u_ctx.susp_step;
    end
  end

  for (genvar s = 0; s < 16; s++) begin : g_perf_slot
    assign perf_slot_state[s] = u_dut.u_buf.u_stager.state_reg[s];
    assign perf_slot_chan[s]  = u_dut.u_buf.u_stager.chan_reg[s];
    assign perf_slot_tag[s]   = u_dut.u_buf.u_stager.tag_reg[s];
    assign perf_slot_grant[s] = u_dut.u_buf.u_stager.alloc_hit[s];
  end

  // Context and stager state codes of mnf_seq_lun, mnf_if and mnf_buf_stager
  localparam logic [`MNF_LS_W-1:0] CTX_IDLE = `MNF_LS_IDLE;
  localparam logic [`MNF_LS_W-1:0] CTX_WB = `MNF_LS_WB;
  localparam logic [`MNF_LS_W-1:0] CTX_BUSY = `MNF_LS_BUSY;
  localparam logic [`MNF_LS_W-1:0] CTX_POLL_GAP = `MNF_LS_POLL_GAP;
  localparam logic [`MNF_LS_W-1:0] CTX_ALLOC = `MNF_LS_ALLOC;
  localparam logic [`MNF_LS_W-1:0] CTX_GROUP = `MNF_LS_GROUP;
  localparam logic [`MNF_LS_W-1:0] CTX_REPORT = `MNF_LS_REPORT;
  localparam logic [`MNF_LS_W-1:0] CTX_CACHE_WAIT = `MNF_LS_CACHE_WAIT;
  localparam logic [3:0] ENGINE_IDLE = 4'd0;
  localparam logic [3:0] ENGINE_WPRE = 4'd8;
  localparam logic [3:0] ENGINE_WPST = 4'd10;
  localparam logic [3:0] ENGINE_WNEXT = 4'd7;
  localparam logic [3:0] ENGINE_RNEXT = 4'd11;
  localparam logic [3:0] SLOT_IDLE = 4'd0;
  localparam logic [3:0] SLOT_ALLOC = 4'd1;
  localparam logic [3:0] SLOT_XWAIT = 4'd13;

  // Phase kind per target from the last command latched on it. Two targets
  // of one channel interleave their phases, so the kind must follow the chip
  // select. Cycles after a chip select and before its first latch are
  // command time, because a new phase always opens with a latch or, for a
  // status or data read, goes straight to the read states.
  perf_phase perf_phases[8][$];
  perf_read perf_lun_reads[128][$];
  perf_read perf_lun_wait[128][$];
  perf_read perf_read_tag[int];
  bit perf_cid_seen[int];
  int perf_kind[8][8];
  int perf_planes[8][8];
  int perf_target[8];
  bit perf_fresh[8];
  bit perf_latch[8];
  bit perf_read_op[128];

  initial begin
    perf = new();
    for (int c = 0; c < 8; c++) begin
      for (int t = 0; t < 8; t++) begin
        perf_kind[c][t] = PERF_CMD;
        perf_planes[c][t] = 0;
      end
      perf_target[c] = 0;
      perf_fresh[c] = 0;
      perf_latch[c] = 0;
    end
    for (int l = 0; l < 128; l++) perf_read_op[l] = 1'b0;
  end

  function automatic int perf_next_kind(int kind, logic [7:0] opcode);
    case (opcode)
      8'h78, 8'h70: return PERF_POLL;
      8'h80, 8'h85: return PERF_PROG;
      8'h00, 8'h05, 8'h06: return PERF_READ;
      8'h30, 8'h31, 8'h32, 8'h3f, 8'he0, 8'h10, 8'h11, 8'h15, 8'hd0, 8'hd1:
        return kind == PERF_POLL ? PERF_CMD : kind;
      default: return PERF_CMD;
    endcase
  endfunction

  function automatic int perf_cause(int c);
    int lun;
    bit stage_units;
    bit staging;
    bit parity_hold;
    stage_units = 0;
    staging = 0;
    parity_hold = 0;
    for (int s = 0; s < 16; s++) begin
      if (perf_slot_chan[s] != 3'(c)) continue;
      if (perf_slot_state[s] == SLOT_XWAIT) parity_hold = 1;
      else if (perf_slot_state[s] == SLOT_ALLOC) stage_units = 1;
      else if (perf_slot_state[s] != SLOT_IDLE) staging = 1;
    end
    if (perf_phase_req[c] != 0) return CAUSE_PHASE;
    if (perf_unit_req[c] != 0) return CAUSE_UNITS;
    for (int l = 0; l < 16; l++) if (perf_ctx_state[c][l] == CTX_CACHE_WAIT) return CAUSE_CHAIN;
    for (int l = 0; l < 16; l++) begin
      lun = 16 * c + l;
      if (perf_ctx_state[c][l] == CTX_GROUP || u_dut.u_sched.lun_slot[lun]) return CAUSE_NEXT;
    end
    if (parity_hold) return CAUSE_XCTX;
    if (stage_units) return CAUSE_STAGE_UNITS;
    if (staging) return CAUSE_STAGING;
    for (int l = 0; l < 16; l++) begin
      lun = 16 * c + l;
      if (u_dut.u_sched.lun_ne[2*lun+1] && u_dut.u_sched.lun_wprog[lun] && !u_dut.u_sched.stg_room &&
          u_dut.u_sched.lun_ops[3*lun+:3] == 3'd0)
        return CAUSE_SLOT;
    end
    for (int l = 0; l < 16; l++) begin
      lun = 16 * c + l;
      if (u_dut.u_sched.lun_ne[2*lun+1] && (u_dut.u_sched.lun_pair_wait[lun] || u_dut.u_sched.lun_pair_wait[lun^1]))
        return CAUSE_PAIR;
    end
    for (int l = 0; l < 16; l++) begin
      logic [`MNF_LS_W-1:0] state;
      state = perf_ctx_state[c][l];
      if (state != CTX_IDLE && state != CTX_BUSY && state != CTX_POLL_GAP && state != CTX_GROUP &&
          state != CTX_CACHE_WAIT)
        return CAUSE_TIMER;
    end
    for (int l = 0; l < 16; l++) begin
      logic [`MNF_LS_W-1:0] state;
      lun = 16 * c + l;
      state = perf_ctx_state[c][l];
      if ((state == CTX_BUSY || state == CTX_POLL_GAP) && (perf_read_op[lun] || u_dut.u_sched.lun_ne[2*lun+:2] != 0))
        return CAUSE_BUSY;
    end
    for (int l = 0; l < 16; l++) begin
      lun = 16 * c + l;
      if (u_dut.u_sched.lun_ne[2*lun+:2] != 0) return CAUSE_HELD;
    end
    return CAUSE_FW;
  endfunction

  // Bus cycles on the die pins. Each target has one open sequence, from a
  // command latch that starts one to the next, and its kind is settled when
  // it closes, because a bare 00h and a page read begin alike.
  localparam int SEQ_READ = 0;
  localparam int SEQ_PLANE = 1;
  localparam int SEQ_CACHE = 2;
  localparam int SEQ_POLL = 3;
  localparam int SEQ_OUT = 4;
  localparam int SEQ_SUSPEND = 5;
  localparam int SEQ_RESUME = 6;
  localparam int SEQ_OTHER = 7;

  // A wait of the same target that ends in a data or status transfer
  // counts with the transfer up to this length, which is tCCS at its SDR
  // reset value, the longest such wait. A longer one is idle.
  localparam longint unsigned PIN_WAIT_LIMIT = 200;

  // A page read of one LUN, from its 00h to its last data output
  class pin_read;
    longint confirm;
    longint unsigned own;
    longint unsigned bytes;
    real share;
    bit out_seen;
    bit suspended;
    bit shared;
  endclass

  // A suspend of one LUN with its polls until the first read, and its resume
  class pin_suspension;
    longint unsigned cycles;
    pin_read reads[$];
  endclass

  int pin_seq_op[8][8];
  int pin_seq_confirm[8][8];
  int pin_seq_addresses[8][8];
  int pin_seq_lun[8][8];
  longint unsigned pin_seq_cycles[8][8];
  longint unsigned pin_seq_bytes[8][8];
  longint pin_seq_confirm_cycle[8][8];
  int pin_lun_select[8][8];
  int pin_last_target[8];
  int pin_out_target[8];
  bit pin_latch[8];
  longint unsigned pin_gap[8];
  longint unsigned pin_gap_window[8];
  longint unsigned pin_gap_causes[8][CAUSES];
  int pin_gap_target[8];
  bit pin_gap_moved[8];
  pin_read pin_open[128];
  pin_suspension pin_susp[128];
  bit pin_suspending[128];
  longint unsigned pin_carry[128];
  pin_read pin_reads[$];
  longint unsigned pin_unshared;
  int pin_cache_reads;

  initial begin
    for (int c = 0; c < 8; c++) begin
      for (int t = 0; t < 8; t++) begin
        pin_seq_op[c][t] = -1;
        pin_seq_confirm[c][t] = -1;
        pin_seq_addresses[c][t] = 0;
        pin_seq_lun[c][t] = 0;
        pin_seq_cycles[c][t] = 0;
        pin_seq_bytes[c][t] = 0;
        pin_seq_confirm_cycle[c][t] = -1;
        pin_lun_select[c][t] = 0;
      end
      pin_last_target[c] = -1;
      pin_out_target[c] = -1;
      pin_latch[c] = 0;
      pin_gap[c] = 0;
      pin_gap_window[c] = 0;
      for (int k = 0; k < CAUSES; k++) pin_gap_causes[c][k] = 0;
      pin_gap_target[c] = -1;
      pin_gap_moved[c] = 0;
    end
    for (int l = 0; l < 128; l++) begin
      pin_suspending[l] = 0;
      pin_carry[l] = 0;
    end
    pin_unshared = 0;
    pin_cache_reads = 0;
  end

  function automatic int pin_seq_kind(int op, int confirm);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    if (op == 8'h78 || op == 8'h70) return SEQ_POLL;
    if (op == 8'h00 && confirm == 8'h30) return SEQ_READ;
    if (op == 8'h00 && confirm == 8'h32) return SEQ_PLANE;
    if ((op == 8'h00 && confirm == 8'h31) || op == 8'h31 || op == 8'h3f) return SEQ_CACHE;
    if (op == 8'h00 || op == 8'h05 || op == 8'h06) return SEQ_OUT;
    if (op == int'(cfg.suspend_op)) return SEQ_SUSPEND;
    if (op == int'(cfg.resume_op)) return SEQ_RESUME;
    return SEQ_OTHER;
  endfunction

  function automatic void pin_close_suspension(int lun);
    pin_suspension suspension;
    suspension = pin_susp[lun];
    pin_susp[lun] = null;
    pin_suspending[lun] = 0;
    if (suspension == null) return;
    if (suspension.reads.size() == 0) pin_unshared += suspension.cycles;
    foreach (suspension.reads[i]) begin
      suspension.reads[i].share += real'(suspension.cycles) / real'(suspension.reads.size());
      suspension.reads[i].shared = 1;
    end
  endfunction

  // A closed sequence goes to the read, suspend or resume of its LUN
  function automatic void pin_account(int lun, int kind, longint unsigned cycles, longint unsigned bytes,
                                      longint confirm);
    pin_read read;
    case (kind)
      SEQ_READ: begin
        read = new();
        read.confirm = confirm;
        read.own = cycles + pin_carry[lun];
        pin_carry[lun] = 0;
        if (pin_susp[lun] != null) begin
          pin_susp[lun].reads.push_back(read);
          pin_suspending[lun] = 0;
          read.suspended = 1;
        end
        pin_open[lun] = read;
        pin_reads.push_back(read);
      end
      SEQ_PLANE: pin_carry[lun] += cycles;
      SEQ_CACHE: begin
        pin_open[lun] = null;
        pin_carry[lun] = 0;
        if (confirm >= 0 && perf.in_window(longint'(confirm))) pin_cache_reads++;
      end
      SEQ_POLL: begin
        if (pin_suspending[lun]) pin_susp[lun].cycles += cycles;
        else if (pin_open[lun] != null && !pin_open[lun].out_seen) pin_open[lun].own += cycles;
      end
      SEQ_OUT: begin
        if (pin_open[lun] != null) begin
          pin_open[lun].own += cycles;
          pin_open[lun].bytes += bytes;
          pin_open[lun].out_seen = 1;
        end
      end
      SEQ_SUSPEND: begin
        pin_open[lun] = null;
        pin_close_suspension(lun);
        pin_susp[lun] = new();
        pin_susp[lun].cycles = cycles;
        pin_suspending[lun] = 1;
      end
      SEQ_RESUME: begin
        pin_open[lun] = null;
        if (pin_susp[lun] != null) pin_susp[lun].cycles += cycles;
        pin_close_suspension(lun);
      end
      default: pin_open[lun] = null;
    endcase
  endfunction

  function automatic void pin_close(int c, int t);
    if (pin_seq_op[c][t] < 0) return;
    pin_account(16 * c + 2 * t + pin_seq_lun[c][t], pin_seq_kind(pin_seq_op[c][t], pin_seq_confirm[c][t]),
                pin_seq_cycles[c][t], pin_seq_bytes[c][t], pin_seq_confirm_cycle[c][t]);
    pin_seq_op[c][t] = -1;
  endfunction

  function automatic void pin_command(int c, int t, logic [7:0] opcode);
    bit confirm;
    int op;
    op = pin_seq_op[c][t];
    case (opcode)
      8'h30, 8'h32, 8'h35, 8'he0, 8'h10, 8'h11, 8'h15, 8'hd0, 8'hd1: confirm = op >= 0 && pin_seq_confirm[c][t] < 0;
      8'h31, 8'h3f: confirm = op == 8'h00 && pin_seq_confirm[c][t] < 0 && pin_seq_addresses[c][t] != 0;
      default: confirm = 0;
    endcase
    if (confirm) begin
      pin_seq_confirm[c][t] = int'(opcode);
      pin_seq_confirm_cycle[c][t] = longint'(cycle);
      return;
    end
    pin_close(c, t);
    pin_seq_op[c][t] = int'(opcode);
    pin_seq_confirm[c][t] = -1;
    pin_seq_addresses[c][t] = 0;
    pin_seq_lun[c][t] = pin_lun_select[c][t];
    pin_seq_cycles[c][t] = 0;
    pin_seq_bytes[c][t] = 0;
    pin_seq_confirm_cycle[c][t] = longint'(cycle);
  endfunction

  // The LUN select is bit 4 of the third row cycle
  function automatic void pin_address(int c, int t, logic [7:0] value);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int op;
    int row_high;
    cfg = mnf_nand_pkg::nand_cfg();
    op = pin_seq_op[c][t];
    if (op == 8'h78 || op == 8'h60 || op == int'(cfg.suspend_op) || op == int'(cfg.resume_op)) row_high = 2;
    else if (op == 8'h00 || op == 8'h06 || op == 8'h80 || op == 8'h81 || op == 8'h85) row_high = 4;
    else row_high = -1;
    if (pin_seq_addresses[c][t] == row_high) begin
      pin_seq_lun[c][t] = int'(value[4]);
      pin_lun_select[c][t] = int'(value[4]);
    end
    pin_seq_addresses[c][t]++;
  endfunction

  // Idle cycles wait in the gap until the next activity shows whether they
  // were a wait of its transfer
  function automatic void pin_gap_end(int c, int bus_class, bit charge);
    if (charge) begin
      perf.pin_bus[c][bus_class] += pin_gap_window[c];
    end else begin
      perf.pin_bus[c][PERF_IDLE] += pin_gap_window[c];
      for (int k = 0; k < CAUSES; k++) perf.pin_idle[c][k] += pin_gap_causes[c][k];
    end
    pin_gap_window[c] = 0;
    for (int k = 0; k < CAUSES; k++) pin_gap_causes[c][k] = 0;
  endfunction

  function automatic void perf_pins_flush();
    for (int c = 0; c < 8; c++) pin_gap_end(c, PERF_IDLE, 1'b0);
  endfunction

  function automatic void perf_pins(int c, int cause);
    int target;
    bit active;
    bit command;
    bit strobe;
    bit data_in;
    bit data_out;
    int op;
    int bus_class;
    target = -1;
    for (int t = 7; t >= 0; t--) if (!phy_ce_n[8*c+t]) target = t;
    active = 0;
    command = 0;
    strobe = 0;
    data_in = phy_dqs_oe[c];
    data_out = 0;
    for (int b = 0; b < 4; b++) begin
      bit cle;
      bit ale;
      bit latch;
      cle = phy_cle[4*c+b];
      ale = phy_ale[4*c+b];
      latch = (cle || ale) && !phy_we_n[4*c+b];
      if (cle || ale) strobe = 1;
      if (!cle && !ale && !phy_we_n[4*c+b]) data_in = 1;
      if (!phy_re_n[4*c+b]) data_out = 1;
      if (latch && !pin_latch[c] && target >= 0) begin
        if (cle) pin_command(c, target, phy_dq_out[32*c+8*b+:8]);
        else pin_address(c, target, phy_dq_out[32*c+8*b+:8]);
        command = 1;
      end
      pin_latch[c] = latch;
    end
    active = target >= 0 && (strobe || data_in || data_out);

    // Captured bytes come back up to 16 cycles after their strobe, which is
    // before the next command of the same target because of tRHW
    if (data_out && target >= 0) pin_out_target[c] = target;
    if (pin_out_target[c] >= 0)
      pin_seq_bytes[c][pin_out_target[c]] += $countones(phy_dq_in_valid[4*c+:4]);

    if (!active) begin
      if (pin_gap[c] == 0) begin
        pin_gap_target[c] = pin_last_target[c];
        pin_gap_moved[c] = 0;
      end
      if (target != pin_gap_target[c]) pin_gap_moved[c] = 1;
      pin_gap[c]++;
      if (perf.in_window(cycle)) begin
        pin_gap_window[c]++;
        pin_gap_causes[c][cause >= 0 ? cause : perf_cause(c)]++;
      end
      return;
    end

    op = pin_seq_op[c][target];
    if (data_in && !strobe) bus_class = (op == 8'h80 || op == 8'h81 || op == 8'h85) ? PERF_PROG : PERF_CMD;
    else if (data_out && !strobe) bus_class = (op == 8'h78 || op == 8'h70) ? PERF_POLL : PERF_READ;
    else bus_class = (op == 8'h78 || op == 8'h70) ? PERF_POLL : PERF_CMD;
    if (pin_gap[c] != 0) begin
      bit charge;
      charge = !command && !strobe && !pin_gap_moved[c] && pin_gap_target[c] == target &&
               pin_gap[c] <= PIN_WAIT_LIMIT;
      pin_gap_end(c, bus_class, charge);
      if (charge) pin_seq_cycles[c][target] += pin_gap[c];
      pin_gap[c] = 0;
    end
    if (perf.in_window(cycle)) perf.pin_bus[c][bus_class]++;
    pin_seq_cycles[c][target]++;
    pin_last_target[c] = target;
  endfunction

  // Bus time per page read whose confirm fell in the window, beside its
  // data beats at four bytes a cycle: its own cycles, and its share of the
  // suspend and resume it was sensed in
  function automatic void perf_pin_reads(longint first, longint last, output int reads, output real own,
                                         output real share, output real data, output real worst,
                                         output int unshared);
    reads = 0;
    own = 0.0;
    share = 0.0;
    data = 0.0;
    worst = 0.0;
    unshared = 0;
    foreach (pin_reads[i]) begin
      pin_read read;
      real beside;
      read = pin_reads[i];
      if (read.confirm < first || read.confirm >= last || !read.out_seen) continue;
      beside = real'(read.own) - real'(read.bytes) / 4.0;
      reads++;
      own += beside;
      share += read.share;
      data += real'(read.bytes) / 4.0;
      if (read.suspended && !read.shared) unshared++;
      if (beside + read.share > worst) worst = beside + read.share;
    end
    if (reads != 0) begin
      own /= reads;
      share /= reads;
      data /= reads;
    end
  endfunction

  function automatic int perf_phase_kind(int c, int l);
    logic [`MNF_PH_W-1:0] params;
    logic [7:0] command;
    params = perf_ph_params[c][l];
    command = params[`MNF_PH_CMD];
    case (params[`MNF_PH_TYPE])
      `MNF_PHT_RDCMD: return command == 8'h31 ? PH_CACHE : PH_READ_CMD;
      `MNF_PHT_CMD: return command == 8'h31 || command == 8'h3f ? PH_CACHE : command == 8'h00 ? PH_OUT_CMD : PH_OTHER;
      `MNF_PHT_CHGCOL: return PH_CHANGE;
      `MNF_PHT_DOUT: return PH_OUT;
      `MNF_PHT_SUSP: return perf_ctx_step[c][l] == `MNF_SUSP_ENTER ? PH_SUSPEND : PH_RESUME;
      `MNF_PHT_POLL, `MNF_PHT_POLL70, `MNF_PHT_STATUS:
        return perf_ctx_step[c][l] == `MNF_SUSP_ENTER ? PH_SUSPEND_POLL :
               perf_ctx_step[c][l] == `MNF_SUSP_RESUMED ? PH_RESUMED_POLL :
               perf_ctx_read[c][l] ? PH_READ_POLL : PH_WRITE_POLL;
      default: return PH_OTHER;
    endcase
  endfunction

  // The first read of the LUN that still lacks the step
  function automatic perf_read perf_read_at(int lun, int step);
    foreach (perf_lun_reads[lun][i]) begin
      perf_read read;
      read = perf_lun_reads[lun][i];
      if (step == 0 && read.command < 0) return read;
      if (step == 1 && read.command >= 0 && read.out_first < 0) return read;
      if (step == 2 && read.left > 0) return read;
    end
    return null;
  endfunction

  // A granted phase joins its channel's queue, and a read phase marks its read
  function automatic void perf_grant(int c, int l);
    perf_phase phase;
    perf_read read;
    logic [`MNF_PH_W-1:0] params;
    int lun;
    lun = 16 * c + l;
    params = perf_ph_params[c][l];
    phase = new();
    phase.lun = l;
    phase.kind = perf_phase_kind(c, l);
    phase.cycles = 0;
    phase.beats = 0;
    case (phase.kind)
      PH_READ_CMD, PH_CACHE: begin
        read = perf_read_at(lun, 0);
        if (read != null && (phase.kind == PH_READ_CMD || params[`MNF_PH_TYPE] == `MNF_PHT_RDCMD ||
                             params[`MNF_PH_CMD] == 8'h31))
          read.command = longint'(cycle);
      end
      PH_READ_POLL: begin
        read = perf_read_at(lun, 1);
        if (read != null && params[`MNF_PH_TYPE] == `MNF_PHT_STATUS) read.status = longint'(cycle);
        if (read != null && params[`MNF_PH_TYPE] != `MNF_PHT_STATUS) read.polls++;
      end
      PH_OUT_CMD, PH_CHANGE: begin
        read = perf_read_at(lun, 1);
        if (read != null) read.out_first = longint'(cycle);
      end
      PH_OUT: begin
        phase.beats = 1152 * longint'(params[`MNF_PH_NCW]);
        read = perf_read_at(lun, 2);
        if (read != null) begin
          if (read.out_first < 0) read.out_first = longint'(cycle);
          read.left -= int'(params[`MNF_PH_NCW]);
          if (read.left <= 0) phase.read = read;
        end
      end
      default: ;
    endcase
    if (perf.in_window(cycle)) perf.phase_count[phase.kind]++;
    perf_phases[c].push_back(phase);
  endfunction

  function automatic void perf_phase_done(int c, int l);
    foreach (perf_phases[c][i]) begin
      perf_phase phase;
      phase = perf_phases[c][i];
      if (phase.lun != l) continue;
      if (perf.in_window(cycle)) begin
        longint unsigned data;
        data = phase.cycles < phase.beats ? phase.cycles : phase.beats;
        perf.phase_cycles[phase.kind] += phase.cycles - data;
        perf.data_beats += data;
      end
      if (phase.read != null) begin
        int lun;
        lun = 16 * c + l;
        phase.read.out_last = longint'(cycle);
        foreach (perf_lun_reads[lun][k])
          if (perf_lun_reads[lun][k] == phase.read) begin
            perf_lun_reads[lun].delete(k);
            break;
          end
      end
      perf_phases[c].delete(i);
      return;
    end
  endfunction

  // A host read as its token reaches sched, matched to the posted command
  function automatic void perf_token_read(logic [`MNF_TOK_W-1:0] token);
    perf_read read;
    nfc_cmd found;
    int lun;
    int c;
    int l;
    found = null;
    foreach (sb.pending[cid]) begin
      nfc_cmd cmd;
      cmd = sb.pending[cid];
      if (perf_cid_seen.exists(cid) || cmd.opcode != `MNF_OP_READ) continue;
      if (cmd.ch != int'(token[`MNF_TOK_CH]) || cmd.tgt != int'(token[`MNF_TOK_TGT]) ||
          cmd.lunsel != int'(token[`MNF_TOK_LUNSEL]) || cmd.row != int'(token[`MNF_TOK_ROW]) ||
          cmd.mask != token[`MNF_TOK_CWMASK])
        continue;
      if (found == null || cmd.submit_cycle < found.submit_cycle) found = cmd;
    end
    if (found == null) return;
    perf_cid_seen[found.cid] = 1;
    c = int'(token[`MNF_TOK_CH]);
    l = 2 * int'(token[`MNF_TOK_TGT]) + int'(token[`MNF_TOK_LUNSEL]);
    lun = 16 * c + l;
    read = new();
    read.cmd = found;
    read.lun = lun;
    read.token = longint'(cycle);
    read.write_ahead = perf_ctx_write[c][l];
    read.suspended_ahead = perf_ctx_susp[c][l];
    perf_read_tag[int'(token[`MNF_TOK_TAG])] = read;
    perf_lun_wait[lun].push_back(read);
    perf.reads.push_back(read);
  endfunction

  // A READ reaching seq takes its host record, or starts one of its own
  function automatic void perf_lop_read(int lun, int tag, logic [3:0] mask);
    perf_read read;
    read = null;
    if (perf_read_tag.exists(tag) && perf_read_tag[tag].lop < 0) begin
      read = perf_read_tag[tag];
      foreach (perf_lun_wait[lun][k])
        if (perf_lun_wait[lun][k] == read) begin
          perf_lun_wait[lun].delete(k);
          break;
        end
    end else begin
      if (perf_read_tag.exists(tag)) perf_read_tag[tag].recoveries++;
      read = new();
      read.lun = lun;
    end
    read.lop = longint'(cycle);
    read.left = $countones(mask);
    perf_lun_reads[lun].push_back(read);
    if (perf.in_window(cycle)) perf.window_reads++;
  endfunction

  function automatic void perf_lop_suspend(int lun);
    foreach (perf_lun_wait[lun][k]) perf_lun_wait[lun][k].suspends++;
  endfunction

  // Suspend conditions of every LUN with a host read waiting in sched
  function automatic void perf_wait_causes();
    for (int lun = 0; lun < 128; lun++) begin
      bit write;
      bit false_cause[WAIT_CAUSES];
      logic [1:0] state;
      if (perf_lun_wait[lun].size() == 0) continue;
      for (int k = 0; k < WAIT_CAUSES; k++) false_cause[k] = 0;
      state = u_dut.u_sched.u_susp.state_reg[lun];
      write = u_dut.u_sched.u_susp.run_reg[lun] || perf_ctx_write[lun/16][lun%16];
      if (!write && !u_dut.u_sched.lun_aged[lun]) continue;
      if (!u_dut.u_sched.u_susp.run_reg[lun]) begin
        if (perf_ctx_write[lun/16][lun%16]) false_cause[WAIT_SEQ] = 1;
        else false_cause[WAIT_AGED_QUEUED] = 1;
      end else if (state == 2'd2) begin
        if (u_dut.u_sched.u_susp.reads_reg[lun] >= u_dut.u_sched.u_susp.max_reads) false_cause[WAIT_READS] = 1;
        else false_cause[WAIT_ELIGIBLE] = 1;
      end else if (state != 2'd0) begin
        false_cause[WAIT_TRANSIT] = 1;
      end else begin
        false_cause[WAIT_OFF] = !u_dut.u_sched.u_susp.enable;
        false_cause[WAIT_MIN_TIME] = !u_dut.u_sched.u_susp.ripe_reg[lun];
        false_cause[WAIT_MAX_COUNT] = u_dut.u_sched.u_susp.count_reg[lun] >= u_dut.u_sched.u_susp.max_count;
        false_cause[WAIT_CACHE] = u_dut.u_sched.u_susp.cache_run_reg[lun];
        false_cause[WAIT_BEHIND] = u_dut.u_sched.u_susp.behind_reg[lun];
        false_cause[WAIT_STAGED] = !u_dut.u_sched.u_susp.no_stage[lun];
        false_cause[WAIT_BARRIER] = u_dut.u_sched.u_susp.barrier[lun];
        false_cause[WAIT_HELD] = !u_dut.u_sched.u_susp.read_ready[lun];
        false_cause[WAIT_ELIGIBLE] = u_dut.u_sched.u_susp.suspend_ok[lun];
      end
      foreach (perf_lun_wait[lun][r]) begin
        perf_lun_wait[lun][r].write_wait++;
        for (int k = 0; k < WAIT_CAUSES; k++) if (false_cause[k]) perf_lun_wait[lun][r].causes[k]++;
      end
    end
  endfunction

  // The watchdog ends the run with $fatal, which skips this block, so it
  // prints the reads itself
  final begin
    if (perf != null && perf.armed && cycle < max_cycles) perf.report_reads();
  end

  // State of the LUNs that still have commands when a run stops early
  function automatic void perf_dump_pending();
    int by_lun[int];
    int shown;
    shown = 0;
    $display("%s firmware model at the stop: %s", perf.label, perf.wait_note == "" ? "no wait noted" : perf.wait_note);
    $display("%s %0d commands without completion", perf.label, sb.pending.num());
    foreach (sb.pending[cid]) begin
      int lun;
      lun = sb.pending[cid].lun();
      if (by_lun.exists(lun)) by_lun[lun]++;
      else by_lun[lun] = 1;
      if (shown < 48)
        $display("%s pending %s xctx %0d posted at cycle %0d", perf.label, sb.pending[cid].describe(),
                 sb.pending[cid].xctx, sb.pending[cid].submit_cycle);
      shown++;
    end
    foreach (by_lun[lun])
      $display("%s LUN %0d (ch %0d tgt %0d lun %0d): %0d pending, seq context state %0d, sched ops %0d lists %b pair wait %b slot %b",
               perf.label, lun, lun / 16, (lun % 16) / 2, lun % 2, by_lun[lun], perf_ctx_state[lun/16][lun%16],
               u_dut.u_sched.lun_ops[3*lun+:3], u_dut.u_sched.lun_ne[2*lun+:2], u_dut.u_sched.lun_pair_wait[lun],
               u_dut.u_sched.lun_slot[lun]);
    for (int s = 0; s < 16; s++)
      if (perf_slot_state[s] != SLOT_IDLE)
        $display("%s stager slot %0d: channel %0d state %0d", perf.label, s, perf_slot_chan[s], perf_slot_state[s]);
  endfunction

  // Report at the window end, or one cycle before the watchdog stops the run
  always @(posedge clk) begin
    if (perf != null && perf.armed) begin
      if (!perf.reported && cycle == perf.window_end) begin
        perf_pins_flush();
        perf.report(cycle, "at the end of the window", 1'b0);
      end
      if (cycle + 1 == max_cycles) begin
        perf_pins_flush();
        if (!perf.reported) perf.report(cycle, "at the cycle watchdog", 1'b1);
        else perf.report_groups();
        perf.report_reads();
        perf_dump_pending();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && perf != null) begin
      // Bus classes
      for (int c = 0; c < 8; c++) begin
        logic [3:0] engine;
        int bus_class;
        int kind;
        int cause;
        cause = -1;
        for (int t = 0; t < 8; t++) begin
          if (!phy_ce_n[8*c+t] && t != perf_target[c]) begin
            perf_target[c] = t;
            perf_fresh[c] = 1;
          end
        end
        // WE_n stays low for several slots of one latch, so only its first
        // slot counts
        for (int b = 0; b < 4; b++) begin
          bit latch;
          latch = phy_cle[4*c+b] && !phy_we_n[4*c+b];
          if (latch && !perf_latch[c]) begin
            logic [7:0] opcode;
            opcode = phy_dq_out[32*c+8*b+:8];
            perf_kind[c][perf_target[c]] = perf_next_kind(perf_kind[c][perf_target[c]], opcode);
            perf_fresh[c] = 0;

            // Planes of a program as they reach the die, counted by its 80h
            if (opcode == 8'h80) perf_planes[c][perf_target[c]]++;
            if ((opcode == 8'h10 || opcode == 8'h15) && perf.in_window(cycle)) begin
              int planes;
              planes = perf_planes[c][perf_target[c]];
              perf.plane_groups[c][planes < 1 ? 1 : planes > 4 ? 4 : planes]++;
            end
            if (opcode == 8'h10 || opcode == 8'h15) perf_planes[c][perf_target[c]] = 0;

            if (perf.in_window(cycle)) begin
              case (opcode)
                8'h30: perf.opcodes[c][0]++;
                8'h31: perf.opcodes[c][1]++;
                8'h3f: perf.opcodes[c][2]++;
                8'h78: perf.opcodes[c][3]++;
                8'h06: perf.opcodes[c][4]++;
                8'h80: perf.opcodes[c][5]++;
                8'h10: perf.opcodes[c][6]++;
                8'h11: perf.opcodes[c][7]++;
                8'h15: perf.opcodes[c][8]++;
                default: ;
              endcase
            end
          end
          perf_latch[c] = latch;
        end

        // Engine cycles go to the oldest phase not yet ended
        if (perf_if_state[c] != ENGINE_IDLE && perf_phases[c].size() != 0) perf_phases[c][0].cycles++;
        if (perf_done_valid[c]) perf_phase_done(c, int'(perf_done_id[c]));
        for (int l = 0; l < 16; l++) if (perf_ph_grant[c][l]) perf_grant(c, l);

        if (perf.in_window(cycle)) begin
          engine = perf_if_state[c];
          kind = perf_kind[c][perf_target[c]];
          if (engine == ENGINE_IDLE) bus_class = PERF_IDLE;
          else if (engine >= ENGINE_WNEXT && engine <= ENGINE_WPST && kind == PERF_PROG) bus_class = PERF_PROG;
          else if (engine >= ENGINE_RNEXT && kind == PERF_READ) bus_class = PERF_READ;
          else if (engine >= ENGINE_RNEXT && kind == PERF_POLL) bus_class = PERF_POLL;
          else if (kind == PERF_POLL && !perf_fresh[c]) bus_class = PERF_POLL;
          else bus_class = PERF_CMD;
          perf.bus[c][bus_class]++;
          if (bus_class == PERF_IDLE) begin
            cause = perf_cause(c);
            perf.idle[c][cause]++;
          end
        end
        perf_pins(c, cause);
      end

      // LUN operations and stripe events
      for (int c = 0; c < 8; c++) begin
        if (u_dut.lop_valid[c] && u_dut.lop_ready[c]) begin
          logic [`MNF_LOP_W-1:0] op;
          op = u_dut.lop_data[c*`MNF_LOP_W+:`MNF_LOP_W];
          if (op[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM) perf.member_sent(int'(op[`MNF_LOP_TAG]), longint'(cycle));
          if (op[`MNF_LOP_OP] == `MNF_LOPC_READ)
            perf_lop_read(16 * c + 2 * op[`MNF_LOP_TGT] + op[`MNF_LOP_LUNSEL], int'(op[`MNF_LOP_TAG]),
                          op[`MNF_LOP_CWMASK]);
          if (op[`MNF_LOP_OP] == `MNF_LOPC_SUSPEND)
            perf_lop_suspend(16 * c + 2 * op[`MNF_LOP_TGT] + op[`MNF_LOP_LUNSEL]);
          if (op[`MNF_LOP_OP] == `MNF_LOPC_READ)
            perf_read_op[16 * c + 2 * op[`MNF_LOP_TGT] + op[`MNF_LOP_LUNSEL]] = 1'b1;
          else if (op[`MNF_LOP_OP] != `MNF_LOPC_SUSPEND && op[`MNF_LOP_OP] != `MNF_LOPC_RESUME)
            perf_read_op[16 * c + 2 * op[`MNF_LOP_TGT] + op[`MNF_LOP_LUNSEL]] = 1'b0;
        end
      end
      perf_wait_causes();
      if (u_dut.tok_valid && u_dut.tok_ready) begin
        logic [`MNF_TOK_W-1:0] token;
        logic [7:0] flags;
        token = u_dut.tok_data;
        flags = token[`MNF_TOK_FLAGS];
        if (token[`MNF_TOK_OPCODE] == `MNF_OP_PROGRAM && flags[`MNF_FLAG_XOR])
          perf.member_token(int'(token[`MNF_TOK_TAG]), int'(token[`MNF_TOK_XCTX]), longint'(cycle));
        if (token[`MNF_TOK_OPCODE] == `MNF_OP_PROG_PARITY)
          perf.parity_token(int'(token[`MNF_TOK_TAG]), int'(token[`MNF_TOK_XCTX]));
        if (token[`MNF_TOK_OPCODE] == `MNF_OP_READ && perf.armed) perf_token_read(token);
      end
      if (u_dut.stg_valid && u_dut.stg_ready) perf.staging_job(int'(u_dut.stg_data[`MNF_STG_TAG]), longint'(cycle));
      for (int s = 0; s < 16; s++)
        if (perf_slot_grant[s]) perf.units_granted(int'(perf_slot_tag[s]), longint'(cycle));
      if (u_dut.std_valid && u_dut.std_ready) perf.staging_done(int'(u_dut.std_data[`MNF_STD_TAG]), longint'(cycle));
      if (u_dut.xj_valid && u_dut.xj_ready)
        perf.xor_job(int'(u_dut.xj_data[`MNF_XJ_TAG]), int'(u_dut.xj_data[`MNF_XJ_CTX]), u_dut.xj_data[`MNF_XJ_MODE]);
      if (u_dut.xjd_valid && u_dut.xjd_ready) perf.xor_done(int'(u_dut.xjd_data[`MNF_JD_TAG]), longint'(cycle));
      for (int x = 0; x < 8; x++) if (u_dut.xor_ctx_release[x]) perf.release_context(x, longint'(cycle));
    end
  end
