// Firmware model, included into mnf_tb_pkg

  // Firmware: register setup, rings, doorbells, completions
  class firmware;
    virtual mnf_apb_if vif;
    scoreboard sb;
    ref_model model;

    bit apb_busy;
    int apb_max_wait = 1;
    int apb_errors_seen;

    longint unsigned sq_base[4];
    int sq_log2[4];
    int sq_tail[4];
    int sq_head[4];
    longint unsigned cq_base;
    int cq_log2;
    int cq_head;
    bit cq_phase;
    int cid_next;
    longint unsigned alloc_next;
    bit service_on;
    int irq_seen;
    int ring_errors;
    int ch_reset_events;
    // Take completions only up to CQ_TAIL, as firmware must once a completion
    // write can fail. Off by default, so that the other tests keep their
    // APB traffic.
    bit cq_to_tail;

    bit [7:0] tim_sdr[16];
    bit [7:0] tim_ddr[16];
    bit [31:0] ltim[8];
    bit [31:0] ctrl_value;
    int coal_count = 4;
    int coal_timer = 400;
    bit [31:0] sched_ctrl = 32'h7;
    bit [23:0] susp_min_time = 24'd4000;
    bit [3:0] susp_max_count = 4'd4;
    bit [3:0] susp_reads = 4'd4;
    bit [31:0] aging_limit = 32'd400_000;
    bit [31:0] rr_ctrl = 32'h7;

    function new(virtual mnf_apb_if vif, scoreboard sb, ref_model model);
      this.vif = vif;
      this.sb = sb;
      this.model = model;
      alloc_next = 64'h0000_0001_0000_0000;
      cid_next = 1;
      // SDR timing mode 0, the reset values
      tim_sdr = '{8'd28, 8'd20, 8'd12, 8'd20, 8'd12, 8'd48, 8'd80, 8'd200,
                  8'd16, 8'd80, 8'd80, 8'd8, 8'd0, 8'd0, 8'd0, 8'd0};
      tim_ddr = '{8'd8, 8'd4, 8'd4, 8'd4, 8'd4, 8'd32, 8'd60, 8'd120,
                  8'd8, 8'd40, 8'd40, 8'd4, 8'd6, 8'd4, 8'd6, 8'd4};
      ltim = '{32'd400, 32'd800, 32'd800, 32'd100, 32'd100, 32'd400, 32'd100, 32'd4000000};
      for (int r = 0; r < 4; r++) begin
        sq_base[r] = 64'h0000_0000_1000_0000 + 64'h10000 * r;
        sq_log2[r] = 6;
      end
      cq_base = 64'h0000_0000_2000_0000;
      forget_rings();
      cq_log2 = 7;
      ctrl_value = 32'h5;
    endfunction

    // Bus access, driven on the falling edge and sampled on the rising edge

    task lock_apb();
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1;
    endtask

    // With now set the setup phase starts in the current cycle, for accesses
    // right after a reset release driven on the same falling edge
    task apb_transfer(bit write, bit [15:0] address, bit [31:0] data, output bit [31:0] rdata,
                      output bit slverr, input bit [3:0] strobe = 4'hf, input bit now = 0);
      int waits;
      lock_apb();
      if (!now) @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = address;
      vif.pwdata = data;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > apb_max_wait) begin
          sb.error($sformatf("APB %s of %04h: no PREADY after %0d wait states",
                             write ? "write" : "read", address, waits));
          break;
        end
      end
      rdata = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
      apb_busy = 0;
    endtask

    task write_reg(bit [15:0] address, bit [31:0] data);
      bit [31:0] unused;
      bit slverr;
      apb_transfer(1, address, data, unused, slverr);
      sb.check(slverr === 1'b0, $sformatf("APB write of %04h answered PSLVERR", address));
    endtask

    task read_reg(bit [15:0] address, output bit [31:0] data);
      bit slverr;
      apb_transfer(0, address, 0, data, slverr);
      sb.check(slverr === 1'b0, $sformatf("APB read of %04h answered PSLVERR", address));
      sb.check(!$isunknown(data), $sformatf("APB read of %04h returned X", address));
    endtask

    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    function longint unsigned alloc(int length, int align);
      longint unsigned address;
      address = (alloc_next + align - 1) & ~(longint'(align) - 1);
      alloc_next = address + length;
      return address;
    endfunction

    // Setup

    task clear_ring_memory(longint unsigned base, int bytes);
      for (int offset = 0; offset < bytes; offset += 32) host_memory::write_line((base + offset) >> 5, '0, '1);
    endtask

    task setup();
      for (int i = 0; i < 16; i++) write_reg(R_TIM_SDR + 16'(4 * i), {24'd0, tim_sdr[i]});
      for (int i = 0; i < 16; i++) write_reg(R_TIM_DDR + 16'(4 * i), {24'd0, tim_ddr[i]});
      for (int i = 0; i < 8; i++) write_reg(R_LTIM + 16'(4 * i), ltim[i]);
      write_reg(R_SCHED_CTRL, sched_ctrl);
      write_reg(R_SUSP_MIN_TIME, {8'd0, susp_min_time});
      write_reg(R_SUSP_MAX_COUNT, {28'd0, susp_max_count});
      write_reg(R_SUSP_READS, {28'd0, susp_reads});
      write_reg(R_AGING_LIMIT, aging_limit);
      write_reg(R_RR_CTRL, rr_ctrl);
      setup_rings();
      write_reg(R_CTRL, ctrl_value);
      model.scramble = ctrl_value[2];
      model.rr_ctrl = rr_ctrl;
    endtask

    task setup_rings();
      clear_ring_memory(cq_base, 32 << cq_log2);
      write_reg(R_CQ_BASE_LO, cq_base[31:0]);
      write_reg(R_CQ_BASE_HI, cq_base[63:32]);
      write_reg(R_CQ_SIZE, cq_log2);
      write_reg(R_CQ_CTRL, 32'h1);
      cq_head = 0;
      cq_phase = 1;
      for (int r = 0; r < 4; r++) begin
        write_reg(sq_reg(r, 'h0), sq_base[r][31:0]);
        write_reg(sq_reg(r, 'h4), sq_base[r][63:32]);
        write_reg(sq_reg(r, 'h8), sq_log2[r]);
        write_reg(sq_reg(r, 'hc), 4);
        write_reg(sq_reg(r, 'h18), 32'h1);
      end
      write_reg(R_COAL_COUNT, coal_count);
      write_reg(R_COAL_TIMER, coal_timer);
      write_reg(R_IRQ_ENABLE, 32'h7);
    endtask

    // Descriptors

    function void write_descriptor(longint unsigned address, nfc_cmd cmd);
      bit [31:0] dw[16];
      dw[0] = {16'(cmd.cid), cmd.flags, cmd.opcode};
      dw[1] = {cmd.faddr, 5'd0, 3'(cmd.xctx), 4'd0, cmd.mask, 1'b0, 1'(cmd.lunsel), 3'(cmd.tgt),
               3'(cmd.ch)};
      dw[2] = {12'd0, 20'(cmd.row)};
      dw[3] = {25'd0, 1'(cmd.dlunsel), 3'(cmd.dtgt), 3'(cmd.dch)};
      dw[4] = 32'(cmd.drow);
      dw[5] = cmd.fdata;
      dw[6] = cmd.meta_ptr[31:0];
      dw[7] = cmd.meta_ptr[63:32];
      for (int k = 0; k < 4; k++) begin
        dw[8+2*k] = cmd.sg[k][31:0];
        dw[9+2*k] = cmd.sg[k][63:32];
      end
      for (int i = 0; i < 16; i++) host_memory::write_dword(address + 4 * i, dw[i]);
    endfunction

    function nfc_cmd new_cmd(byte unsigned opcode, int ch, int tgt, int lunsel, int row,
                             bit [3:0] mask);
      nfc_cmd cmd;
      cmd = new();
      cmd.cid = cid_next;
      cid_next = (cid_next + 1) & 16'hffff;
      cmd.opcode = opcode;
      cmd.ring = (opcode == OP_READ) ? 0 : (opcode == OP_PROGRAM || opcode == OP_ERASE) ? 1 :
          (opcode == OP_MOVE) ? 2 : 3;
      cmd.ch = ch;
      cmd.tgt = tgt;
      cmd.lunsel = lunsel;
      cmd.row = row;
      cmd.mask = mask;
      return cmd;
    endfunction

    // Buffers: data 4 KiB aligned unless offset is given, metadata 512 bytes
    function void attach_buffers(nfc_cmd cmd, int sg_offset = 0);
      cmd.meta_ptr = alloc(4 * META_BYTES, 32);
      for (int k = 0; k < 4; k++) cmd.sg[k] = alloc(DATA_BYTES + sg_offset, 4096) + sg_offset;
    endfunction

    // Host memory of a program: data and the 12 firmware bytes of each slot
    function void fill_program_buffers(nfc_cmd cmd);
      for (int k = 0; k < 4; k++) begin
        if (cmd.expect_cw[k] == null) begin
          cmd.expect_cw[k] = new();
          cmd.expect_cw[k].randomize_info();
        end
        for (int i = 0; i < DATA_BYTES; i++)
          host_memory::write_byte(cmd.sg[k] + i, cmd.expect_cw[k].bytes[i]);
        // The CRC bytes from the host are garbage on purpose, the encoder must replace them
        for (int i = 0; i < META_BYTES; i++)
          host_memory::write_byte(cmd.meta_ptr + 128 * k + i,
                                  (i % 16 < 12) ? cmd.expect_cw[k].bytes[DATA_BYTES+i] : 8'($urandom));
      end
    endfunction

    function int ring_space(int ring);
      int size;
      size = 1 << sq_log2[ring];
      return size - 1 - ((sq_tail[ring] - sq_head[ring] + size) % size);
    endfunction

    // Puts the descriptor in its ring; the doorbell is rung separately
    task post(nfc_cmd cmd);
      bit [31:0] head;
      while (ring_space(cmd.ring) == 0) begin
        doorbell(cmd.ring);
        read_reg(sq_reg(cmd.ring, 'h14), head);
        sq_head[cmd.ring] = int'(head[11:0]);
        if (ring_space(cmd.ring) == 0) wait_cycles(50);
      end
      model.predict(cmd);
      sb.expect_cmd(cmd);
      cmd.submit_cycle = sb.cycle;
      write_descriptor(sq_base[cmd.ring] + 64 * sq_tail[cmd.ring], cmd);
      if (sb.trace)
        $display("[%0d] post %s flags %02h context %0d at %h", sb.cycle, cmd.describe(), cmd.flags, cmd.xctx,
                 sq_base[cmd.ring] + 64 * sq_tail[cmd.ring]);
      sq_tail[cmd.ring] = (sq_tail[cmd.ring] + 1) % (1 << sq_log2[cmd.ring]);
    endtask

    task doorbell(int ring);
      write_reg(sq_reg(ring, 'h10), sq_tail[ring]);
    endtask

    task submit(nfc_cmd cmd);
      post(cmd);
      doorbell(cmd.ring);
    endtask

    // Completions, taken on the interrupt

    function bit [31:0] cq_dword(int slot, int i);
      return host_memory::read_dword(cq_base + 32 * slot + 4 * i);
    endfunction

    task drain_cq();
      int taken;
      int tail;
      bit [31:0] value;
      taken = 0;
      tail = -1;
      if (cq_to_tail) begin
        read_reg(R_CQ_TAIL, value);
        tail = int'(value[11:0]);
      end
      forever begin
        bit [31:0] entry[8];
        if (cq_head == tail) break;
        for (int i = 0; i < 8; i++) entry[i] = cq_dword(cq_head, i);
        if (entry[0][24] != cq_phase) break;
        sb.complete(entry);
        cq_head++;
        if (cq_head == (1 << cq_log2)) begin
          cq_head = 0;
          cq_phase = !cq_phase;
        end
        taken++;
      end
      if (taken != 0) write_reg(R_CQ_HEAD, cq_head);
    endtask

    task service();
      bit [31:0] status;
      bit [31:0] value;
      service_on = 1;
      forever begin
        @(posedge vif.clk);
        if (sb.cycle % 1024 == 0) sb.check_trace();
        if (!service_on || vif.rst_n !== 1'b1 || vif.irq !== 1'b1) continue;
        irq_seen++;
        read_reg(R_IRQ_STATUS, status);
        write_reg(R_IRQ_STATUS, status);
        if (status[1]) begin
          ring_errors++;
          read_reg(R_ERR_STATUS, value);
          write_reg(R_ERR_STATUS, value);
        end
        if (status[2]) ch_reset_events++;
        drain_cq();
      end
    endtask

    task wait_idle(int max_cycles);
      int waited;
      waited = 0;
      while (sb.pending.num() != 0 && waited < max_cycles) begin
        wait_cycles(100);
        waited += 100;
      end
      if (sb.pending.num() != 0) begin
        foreach (sb.pending[cid]) sb.error($sformatf("%s: no completion", sb.pending[cid].describe()));
      end
    endtask

    // End-of-test register checks
    task check_idle_registers();
      bit [31:0] value;
      // The last completion entry is in host memory before its write response,
      // which the AXI model may hold for up to 5 us, and q frees the tag only
      // then. So we give the block 10,000 cycles to go idle before checking.
      for (int waited = 0; waited < 10_000; waited += 100) begin
        read_reg(R_STATUS, value);
        if (value[0]) break;
        wait_cycles(100);
      end
      read_reg(R_TAGS_FREE, value);
      sb.check(value[9:0] == 10'd512 || value == 32'd512, $sformatf("TAGS_FREE reads %0d at the end", value));
      read_reg(R_STATUS, value);
      sb.check(value[0] == 1'b1, "STATUS.IDLE clear with nothing in flight");
      read_reg(R_CQ_TAIL, value);
      sb.check(int'(value[11:0]) == cq_head, $sformatf("CQ_TAIL %0d, firmware head %0d", value, cq_head));
    endtask

    // State after a global reset: registers are back at reset values
    function void forget_rings();
      for (int r = 0; r < 4; r++) begin
        sq_tail[r] = 0;
        sq_head[r] = 0;
      end
      cq_head = 0;
      cq_phase = 1;
      apb_busy = 0;
    endfunction
  endclass

