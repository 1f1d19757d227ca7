// AXI4 subordinate over the sparse host memory, with latency, back-pressure and errors
module mnf_axi_mem
  import mnf_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  4:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  4:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  4:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  4:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  typedef struct {
    int id;
    longint unsigned address;
    int beats;
    int sent;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strobe;
    bit         last;
  } beat_t;

  typedef struct {
    int id;
    bit [1:0] resp;
    longint unsigned ready_cycle;
  } resp_t;

  longint unsigned cycle;
  burst_t aw_queue[$];
  beat_t w_queue[$];
  resp_t b_queue[$];
  burst_t r_bursts[$];
  int writes_out[32];
  int reads_out[32];
  localparam int OUTSTANDING_LIMIT = 32;

  // Bursts from address handshake to B, or to the last R beat
  int writes_total;
  int reads_total;
  bit writes_over;
  bit reads_over;
  int w_beat;
  bit [1:0] w_resp;
  int protocol_errors;

  // Statistics read by tests
  int aw_count;
  int ar_count;
  int w_beats;
  int r_beats;
  int stall_cycles;
  int max_reads_out;
  int max_writes_out;
  int max_per_id;
  bit trace;

  function automatic bit chance(int pct);
    return pct >= 100 || ($urandom % 100) < pct;
  endfunction

  function automatic int latency(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom % (hi - lo + 1));
  endfunction


  task automatic protocol_error(string message);
    protocol_errors++;
    $error("AXI protocol: %s", message);
  endtask

  // Checks that the address channel rules hold for one burst
  task automatic check_burst(string kind, logic [4:0] id, logic [63:0] address, logic [7:0] len,
                             logic [2:0] size, logic [1:0] burst);
    longint unsigned last_byte;
    last_byte = address + 32 * (len + 1) - 1;
    if (len > 8'd127) protocol_error($sformatf("%s burst of %0d beats", kind, len + 1));
    if (burst != 2'b01) protocol_error($sformatf("%s burst type %0d", kind, burst));
    if (size != 3'd5) protocol_error($sformatf("%s size %0d", kind, size));
    if (address[4:0] != 0) protocol_error($sformatf("%s address %h not 32-byte aligned", kind, address));
    if ((address >> 12) != (last_byte >> 12))
      protocol_error($sformatf("%s burst at %h of %0d beats crosses 4 KiB", kind, address, len + 1));
    if ($isunknown({id, address, len}))
      protocol_error($sformatf("%s address channel has X", kind));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_bursts.delete();
      for (int i = 0; i < 32; i++) begin
        writes_out[i] = 0;
        reads_out[i] = 0;
      end
      writes_total = 0;
      reads_total = 0;
      writes_over = 0;
      reads_over = 0;
      w_beat = 0;
      w_resp = 2'b00;
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;

      // Write address
      if (awvalid && awready) begin
        burst_t burst;
        check_burst("write", awid, awaddr, awlen, awsize, awburst);
        writes_out[awid]++;
        writes_total++;
        if (writes_out[awid] > max_per_id) max_per_id = writes_out[awid];
        burst.id = int'(awid);
        burst.address = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.sent = 0;
        burst.ready_cycle = 0;
        aw_queue.push_back(burst);
        aw_count++;
        if (trace) $display("[%0d] AXI AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
      end

      // Write data, which may run ahead of its address
      if (wvalid && wready) begin
        beat_t beat;
        if ($isunknown({wlast, wstrb})) protocol_error("W channel has X");
        beat.data = wdata;
        beat.strobe = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
        if (trace) $display("[%0d] AXI W data %h strb %h last %0d", cycle, wdata[127:0], wstrb, wlast);
        w_beats++;
      end

      // Join beats to bursts in address order
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        beat_t beat;
        longint unsigned address;
        bit [1:0] resp;
        beat = w_queue.pop_front();
        address = aw_queue[0].address + 32 * w_beat;
        resp = axi_config::response(address);
        if (resp != 2'b00) begin
          w_resp = resp;
          axi_config::injected_wr++;
        end else begin
          host_memory::write_line(address >> 5, beat.data, beat.strobe);
        end
        if (beat.last != (w_beat == aw_queue[0].beats - 1))
          protocol_error($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last,
                                   w_beat, aw_queue[0].beats, aw_queue[0].address));
        w_beat++;
        if (w_beat == aw_queue[0].beats) begin
          resp_t response;
          response.id = aw_queue[0].id;
          response.resp = w_resp;
          response.ready_cycle = cycle + latency(axi_config::wr_lat_min, axi_config::wr_lat_max);
          b_queue.push_back(response);
          void'(aw_queue.pop_front());
          w_beat = 0;
          w_resp = 2'b00;
        end
      end

      // Write response, any ready one in random order
      if (bvalid && bready) begin
        writes_out[bid]--;
        writes_total--;
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int pick;
        int candidates[$];
        bit [31:0] id_seen;
        candidates.delete();
        id_seen = '0;
        for (int i = 0; i < b_queue.size(); i++) begin
          if (!id_seen[b_queue[i].id] && b_queue[i].ready_cycle <= cycle) candidates.push_back(i);
          id_seen[b_queue[i].id] = 1'b1;
        end
        if (candidates.size() != 0 && chance(axi_config::b_valid_pct)) begin
          pick = candidates[$urandom%candidates.size()];
          bvalid <= 1'b1;
          bid <= 5'(b_queue[pick].id);
          bresp <= b_queue[pick].resp;
          b_queue.delete(pick);
        end
      end

      // Read address
      if (arvalid && arready) begin
        burst_t burst;
        check_burst("read", arid, araddr, arlen, arsize, arburst);
        reads_out[arid]++;
        reads_total++;
        if (reads_out[arid] > max_per_id) max_per_id = reads_out[arid];
        burst.id = int'(arid);
        burst.address = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + latency(axi_config::rd_lat_min, axi_config::rd_lat_max);
        r_bursts.push_back(burst);
        ar_count++;
        if (trace) $display("[%0d] AXI AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      end

      // Read data, interleaved beat by beat among ready bursts
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_beats++;
        if (rlast) begin
          reads_out[rid]--;
          reads_total--;
        end
      end
      if (!rvalid || rready) begin
        int candidates[$];
        bit [31:0] id_seen;
        candidates.delete();
        id_seen = '0;
        for (int i = 0; i < r_bursts.size(); i++) begin
          if (!id_seen[r_bursts[i].id] && r_bursts[i].ready_cycle <= cycle) candidates.push_back(i);
          id_seen[r_bursts[i].id] = 1'b1;
        end
        if (candidates.size() != 0 && chance(axi_config::r_valid_pct)) begin
          int pick;
          longint unsigned address;
          bit [1:0] resp;
          pick = candidates[$urandom%candidates.size()];
          address = r_bursts[pick].address + 32 * r_bursts[pick].sent;
          resp = axi_config::response(address);
          if (resp != 2'b00) axi_config::injected_rd++;
          rvalid <= 1'b1;
          if (trace)
            $display("[%0d] AXI R id %0d addr %h data %h resp %0d", cycle, r_bursts[pick].id, address,
                     host_memory::read_line(address >> 5) & 256'hffff_ffff_ffff_ffff, resp);
          rid <= 5'(r_bursts[pick].id);
          rdata <= host_memory::read_line(address >> 5);
          rresp <= resp;
          r_bursts[pick].sent++;
          rlast <= (r_bursts[pick].sent == r_bursts[pick].beats);
          if (r_bursts[pick].sent == r_bursts[pick].beats) r_bursts.delete(pick);
        end
      end

      // Outstanding limit, one error each time a count passes 32
      if (reads_total > max_reads_out) max_reads_out = reads_total;
      if (writes_total > max_writes_out) max_writes_out = writes_total;
      if (reads_total > OUTSTANDING_LIMIT && !reads_over)
        protocol_error($sformatf("%0d reads outstanding at cycle %0d", reads_total, cycle));
      if (writes_total > OUTSTANDING_LIMIT && !writes_over)
        protocol_error($sformatf("%0d writes outstanding at cycle %0d", writes_total, cycle));
      reads_over = reads_total > OUTSTANDING_LIMIT;
      writes_over = writes_total > OUTSTANDING_LIMIT;
      if ((awvalid && !awready) || (wvalid && !wready) || (arvalid && !arready)) stall_cycles++;

      awready <= chance(axi_config::aw_ready_pct);
      wready <= chance(axi_config::w_ready_pct);
      arready <= chance(axi_config::ar_ready_pct);
    end
  end

  // Manager handshake rules
  property p_stable(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_aw_stable :
  assert property (p_stable(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}))
  else $error("AW changed before its handshake");
  a_w_stable :
  assert property (p_stable(wvalid, wready, {wdata, wstrb, wlast}))
  else $error("W changed before its handshake");
  a_ar_stable :
  assert property (p_stable(arvalid, arready, {arid, araddr, arlen, arsize, arburst}))
  else $error("AR changed before its handshake");

  // The first reset cycle still shows the random initial state
  logic reset_seen;
  always @(posedge clk) reset_seen <= !rst_n;

  // Set here rather than at the declarations, where random initial state won
  initial begin
    reset_seen = 1'b0;
    cycle = 0;
    protocol_errors = 0;
    aw_count = 0;
    ar_count = 0;
    w_beats = 0;
    r_beats = 0;
    stall_cycles = 0;
    max_reads_out = 0;
    max_writes_out = 0;
    max_per_id = 0;
    trace = $test$plusargs("axi_trace");
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else $error("AXI VALID or READY high in reset");

endmodule
