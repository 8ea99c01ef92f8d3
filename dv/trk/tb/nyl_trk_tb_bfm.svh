// =============================================================================
// nyl_trk_tb_bfm.svh
// APB4 master and input stream source
// =============================================================================

// =============================================================================
// APB4 master
// =============================================================================

class nyl_trk_apb_bfm;

  virtual nyl_trk_apb_if vif;
  virtual nyl_trk_ctrl_if ctrl;
  semaphore key;
  int idle_max = 2;
  longint unsigned setup_cycle;
  longint unsigned access_cycle;
  longint unsigned done_cycle;
  int transfers;
  // Transfers of a burst follow each other with no idle cycle
  bit in_burst;
  bit burst_started;

  function new(virtual nyl_trk_apb_if vif_handle, virtual nyl_trk_ctrl_if ctrl_handle);
    vif = vif_handle;
    ctrl = ctrl_handle;
    key = new(1);
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // With at set, the first access cycle is cycle at
  task transfer(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                output bit [31:0] rdata, output bit slverr, input longint unsigned at = 0);
    longint unsigned resets;
    int waits;
    if (!in_burst) key.get();
    if (!in_burst || !burst_started) begin
      @(posedge vif.clk);
      if (at != 0) begin
        if (cycle + 2 > at) fail($sformatf("APB access at cycle %0d asked for too late", at));
        while (cycle + 2 < at) @(posedge vif.clk);
      end else begin
        repeat ($urandom_range(idle_max)) @(posedge vif.clk);
      end
    end
    burst_started = in_burst;

    // Setup
    setup_cycle = cycle + 1;
    access_cycle = cycle + 2;
    resets = reset_cycles;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? data : $urandom;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);
    if (!ctrl.in_reset && (vif.pready !== 1'b0 || vif.pslverr !== 1'b0))
      fail($sformatf("APB 0x%03h: pready or pslverr set in the setup cycle", addr));

    // Access, one wait state
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    if (!ctrl.in_reset && (vif.pready !== 1'b0 || vif.pslverr !== 1'b0))
      fail($sformatf("APB 0x%03h: pready or pslverr set in the first access cycle", addr));
    waits = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits == 100) note($sformatf("APB %s of 0x%03h still waiting for pready",
                                       write ? "write" : "read", addr));
    end
    if (reset_cycles == resets && waits != 1)
      fail($sformatf("APB 0x%03h: %0d wait states, expected exactly one", addr, waits));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata)))
      fail($sformatf("APB %s of 0x%03h completed with unknown data or error",
                     write ? "write" : "read", addr));
    if (!in_burst) idle();
    done_cycle = cycle;
    transfers++;
    if (!in_burst) key.put();
  endtask

  // After the process of a transfer was killed
  function void recover();
    key = new(1);
    in_burst = 1'b0;
    burst_started = 1'b0;
    idle();
  endfunction

  // Between the two calls the caller must not wait, so that each setup
  // follows the last access cycle of the transfer before it
  task burst_begin();
    key.get();
    in_burst = 1'b1;
    burst_started = 1'b0;
  endtask

  task burst_end();
    if (burst_started) idle();
    in_burst = 1'b0;
    burst_started = 1'b0;
    key.put();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF,
             input longint unsigned at = 0);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr, at);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr,
            input longint unsigned at = 0);
    transfer(1'b0, addr, '0, 4'h0, data, slverr, at);
  endtask

  // A setup phase whose access phase never comes: psel for one cycle with
  // penable low, then dropped, which APB4 does not allow
  task setup_only(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    key.get();
    @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= data;
    vif.pstrb   <= strb;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);
    idle();
    repeat (3) begin
      @(posedge vif.clk);
      if (!ctrl.in_reset && (vif.pready !== 1'b0 || vif.pslverr !== 1'b0))
        fail($sformatf("APB 0x%03h: pready or pslverr after a setup phase alone", addr));
    end
    key.put();
  endtask

endclass

// =============================================================================
// Input stream source
// =============================================================================

class nyl_trk_frame;
  int tid;
  nyl_trk_beat_t beats[$];
  bit last[$];
  bit no_gaps;
  // First beat shown no earlier than this cycle
  longint unsigned start_at;
  int accepted;
  bit done;
  longint unsigned first_cycle;
  longint unsigned last_cycle;

  // Beats in order with TLAST on the final one
  function void fill(int tag, const ref nyl_trk_beat_t frame_beats[$]);
    tid = tag;
    beats = frame_beats;
    last.delete();
    foreach (beats[index]) last.push_back(index == beats.size() - 1);
  endfunction
endclass

class nyl_trk_axis_source;

  virtual nyl_trk_axis_if vif;
  nyl_trk_frame frames[$];
  int gap_percent;
  bit hold;
  int generation;
  longint unsigned beats_accepted;

  function new(virtual nyl_trk_axis_if vif_handle);
    vif = vif_handle;
  endfunction

  function void push(nyl_trk_frame frame);
    frames.push_back(frame);
  endfunction

  // Drop every queued frame and the one in flight
  function void flush();
    generation++;
    frames.delete();
  endfunction

  function bit idle();
    return frames.size() == 0;
  endfunction

  // Valid is written once per time step, because two nonblocking writes to one
  // signal in one step can lose the second after a timing resume in Verilator
  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tlast  <= 1'b0;
    vif.tid    <= '0;
    forever begin
      nyl_trk_frame frame;
      int frame_generation;
      if (frames.size() == 0) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
        continue;
      end
      frame = frames[0];
      frame_generation = generation;
      while (frame_generation == generation && cycle + 1 < frame.start_at) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
      end

      for (int index = 0; index < frame.beats.size(); index++) begin
        // Gaps and holds
        while (frame_generation == generation && (hold || (!frame.no_gaps && gap_percent != 0 &&
               $urandom_range(99) < gap_percent))) begin
          vif.tvalid <= 1'b0;
          vif.tdata  <= {8{$urandom}};
          vif.tlast  <= 1'($urandom);
          vif.tid    <= 8'($urandom);
          @(posedge vif.clk);
        end
        if (frame_generation != generation) break;

        // Present and wait for the handshake
        vif.tvalid <= 1'b1;
        vif.tdata  <= frame.beats[index];
        vif.tlast  <= frame.last[index];
        vif.tid    <= (index == 0) ? 8'(frame.tid) : 8'($urandom);
        forever begin
          @(posedge vif.clk);
          if (frame_generation != generation || vif.tready === 1'b1) break;
        end
        if (frame_generation != generation) break;

        if (index == 0) frame.first_cycle = cycle;
        frame.accepted++;
        beats_accepted++;
        progress();
      end

      if (frame_generation == generation) begin
        frame.done = 1'b1;
        frame.last_cycle = cycle;
        void'(frames.pop_front());
      end else begin
        vif.tvalid <= 1'b0;
      end
    end
  endtask

endclass
