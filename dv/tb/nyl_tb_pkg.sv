// =============================================================================
// nyl_tb_pkg.sv
// Bus models, scoreboard and test environment
// =============================================================================

package nyl_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import nyl_model_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCapability = 12'h004;
  localparam bit [11:0] RegLimits = 12'h008;
  localparam bit [11:0] RegJobCfg = 12'h010;
  localparam bit [11:0] RegJobLlr0 = 12'h014;
  localparam bit [11:0] RegJobLlr1 = 12'h018;
  localparam bit [11:0] RegJobThr = 12'h01C;
  localparam bit [11:0] RegSubmit = 12'h020;
  localparam bit [11:0] RegQueueStatus = 12'h024;
  localparam bit [11:0] RegAbort = 12'h028;
  localparam bit [11:0] RegTagRelease = 12'h02C;
  localparam bit [11:0] RegCplHead0 = 12'h030;
  localparam bit [11:0] RegCplHead1 = 12'h034;
  localparam bit [11:0] RegCplPop = 12'h038;
  localparam bit [11:0] RegIrqStatus = 12'h040;
  localparam bit [11:0] RegIrqEnable = 12'h044;
  localparam bit [11:0] RegErrStatus = 12'h048;
  localparam bit [11:0] RegCtAddr = 12'h050;
  localparam bit [11:0] RegCtData = 12'h054;
  localparam bit [11:0] RegCodeBase = 12'h080;
  localparam bit [11:0] RegPerfCtrl = 12'h100;
  localparam bit [11:0] RegPerfBusy = 12'h104;
  localparam bit [11:0] RegPerfUseful = 12'h108;
  localparam bit [11:0] RegPerfStall = 12'h10C;
  localparam bit [11:0] RegPerfPostWr = 12'h110;
  localparam bit [11:0] RegPerfSignWr = 12'h114;
  localparam bit [11:0] RegPerfMagWr = 12'h118;
  localparam bit [11:0] RegPerfJobs = 12'h11C;

  localparam bit [31:0] IdValue = 32'h4E59_4C01;

  // Sticky error bits
  localparam int ErrSubmitFull = 0;
  localparam int ErrSubmitTag = 1;
  localparam int ErrSubmitCode = 2;
  localparam int ErrSubmitFeature = 3;
  localparam int ErrSubmitFenced = 4;
  localparam int ErrCodeLocked = 5;
  localparam int ErrCodeHeader = 6;
  localparam int ErrBadAccess = 7;
  localparam int ErrUnknownFrame = 8;
  localparam int ErrAbortMiss = 9;
  localparam int ErrLateAbort = 10;
  localparam int ErrPopEmpty = 11;
  localparam int ErrCtClearing = 12;
  localparam int NumErr = 13;

  // Queue and code limits
  localparam int JobDepth = 16;
  localparam int CplDepth = 16;
  localparam int NumSlots = 4;
  localparam int TableDepth = 800;

  localparam string ErrNames[NumErr] = '{
      "SUBMIT_FULL",
      "SUBMIT_TAG",
      "SUBMIT_CODE",
      "SUBMIT_FEATURE",
      "SUBMIT_FENCED",
      "CODE_LOCKED",
      "CODE_HEADER",
      "BAD_ACCESS",
      "UNKNOWN_FRAME",
      "ABORT_MISS",
      "LATE_ABORT",
      "POP_EMPTY",
      "CT_CLEARING"
  };

  // Code table clearing after reset, one entry of every slot a cycle
  localparam int QueueCtClearing = 18;
  localparam int CtClearCycles = 3200;

  function automatic bit [11:0] reg_code_cfg(int slot);
    return RegCodeBase + 12'(32 * slot);
  endfunction

  function automatic bit [11:0] reg_code_deg(int slot, int word);
    return RegCodeBase + 12'(32 * slot + 4 + 4 * word);
  endfunction

  function automatic string err_names(bit [31:0] bits);
    string text;
    text = "";
    for (int index = 0; index < NumErr; index++)
    if (bits[index]) text = {text, (text.len() != 0) ? " " : "", ErrNames[index]};
    if (bits[31:NumErr] != 0) text = {text, $sformatf(" reserved 0x%0h", bits[31:NumErr])};
    return (text.len() == 0) ? "none" : text;
  endfunction

  // ===========================================================================
  // Run state
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned progress_cycle;
  longint unsigned stall_limit = 200_000;
  longint unsigned cycle_limit = 20_000_000;
  int error_count;
  int error_limit = 10;
  bit finished;

  function automatic void progress();
    progress_cycle = cycle;
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void finish_test();
    if (finished) return;
    finished = 1'b1;
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction

  function automatic void fail(string message);
    error_count++;
    $display("[%0d] ERROR %s", cycle, message);
    if (error_count >= error_limit) begin
      $display("[%0d] error limit reached", cycle);
      finish_test();
    end
  endfunction

  // ===========================================================================
  // Fault requests, applied by nyl_tb
  // ===========================================================================

  typedef enum int {
    FaultBank0,
    FaultBank1,
    FaultSign,
    FaultMagnitude,
    FaultQFifo,
    FaultCopyA,
    FaultCopyB
  } nyl_fault_target_e;

  typedef struct {
    nyl_fault_target_e target;
    int unsigned word;
    int unsigned bit_index;
  } nyl_fault_t;

  nyl_fault_t fault_requests[$];

  // ===========================================================================
  // Payload checks, independent of the model
  // ===========================================================================

  bit [31:0] crc_table[256];
  bit crc_table_ready;

  // Byte-wise IEEE 802.3 CRC-32
  function automatic bit [31:0] tb_crc32(byte unsigned data[$]);
    bit [31:0] crc;
    if (!crc_table_ready) begin
      for (int index = 0; index < 256; index++) begin
        crc = 32'(index);
        repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
        crc_table[index] = crc;
      end
      crc_table_ready = 1'b1;
    end
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) crc = (crc >> 8) ^ crc_table[(crc[7:0]^data[index])];
    return ~crc;
  endfunction

  // Streamed information beats to payload bytes
  function automatic void stream_bytes(int lanes_used, nyl_beat_t beats[$],
                                       output byte unsigned bytes[$]);
    bytes.delete();
    for (int index = 0; index < beats.size() * lanes_used / 8; index++) begin
      byte unsigned value;
      for (int position = 0; position < 8; position++)
      value[position] = beats[(index*8+position)/lanes_used][(index*8+position)%lanes_used];
      bytes.push_back(value);
    end
  endfunction

  function automatic bit stream_crc_ok(int lanes_used, nyl_beat_t beats[$]);
    byte unsigned bytes[$];
    bit [31:0] received;
    stream_bytes(lanes_used, beats, bytes);
    if (bytes.size() <= 4) return 1'b0;
    received = {bytes[$], bytes[$-1], bytes[$-2], bytes[$-3]};
    repeat (4) void'(bytes.pop_back());
    return tb_crc32(bytes) == received;
  endfunction

  // ===========================================================================
  // APB4 master
  // ===========================================================================

  class nyl_apb_bfm;

    virtual nyl_apb_if vif;
    semaphore key;
    longint unsigned done_cycle;
    // First access cycle of the last transfer, where the block decides
    longint unsigned access_cycle;
    int transfers;

    function new(virtual nyl_apb_if vif_handle);
      vif = vif_handle;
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

    task transfer(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                  output bit [31:0] rdata, output bit slverr);
      key.get();
      @(posedge vif.clk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? data : $urandom;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      @(posedge vif.clk);
      access_cycle = cycle;
      while (vif.pready !== 1'b1) @(posedge vif.clk);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata)))
        fail($sformatf(
             "APB %s of 0x%03h completed with unknown data or error", write ? "write" : "read", addr
             ));
      idle();
      done_cycle = cycle;
      transfers++;
      key.put();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, slverr);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      transfer(1'b0, addr, '0, 4'h0, data, slverr);
    endtask

  endclass

  // ===========================================================================
  // Input stream source
  // ===========================================================================

  class nyl_in_frame;
    int tid;
    nyl_beat_t beats[$];
    bit last[$];
    // Hold before this beat until cleared
    int hold_at = -1;
    // Random TID on beats after the first
    bit scramble_tid;
    int accepted;
    bit done;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  endclass

  class nyl_axis_source;

    virtual nyl_axis_if vif;
    nyl_in_frame frames[$];
    int gap_percent;
    bit hold;
    int generation;
    longint unsigned beats_accepted;
    longint unsigned first_beat_cycle;
    bit any_beat;

    function new(virtual nyl_axis_if vif_handle);
      vif = vif_handle;
    endfunction

    function void push(nyl_in_frame frame);
      frames.push_back(frame);
    endfunction

    // Drop every queued frame and the one in flight
    function void flush();
      generation++;
      frames.delete();
      vif.tvalid <= 1'b0;
    endfunction

    function bit idle();
      return frames.size() == 0;
    endfunction

    // Two nonblocking writes to one signal in one time step can lose the
    // second after a timing resume in Verilator, so valid is written once per step.
    task run();
      vif.tdata <= '0;
      vif.tlast <= 1'b0;
      vif.tid   <= '0;
      vif.tuser <= 1'b0;
      forever begin
        nyl_in_frame frame;
        int frame_generation;
        if (frames.size() == 0) begin
          vif.tvalid <= 1'b0;
          @(posedge vif.clk);
          continue;
        end
        frame = frames[0];
        frame_generation = generation;

        for (int index = 0; index < frame.beats.size(); index++) begin
          // Gaps and holds
          while (frame_generation == generation && (hold || index == frame.hold_at ||
                 (gap_percent != 0 && $urandom_range(
              99
          ) < gap_percent))) begin
            vif.tvalid <= 1'b0;
            @(posedge vif.clk);
          end
          if (frame_generation != generation) break;

          // Present and wait for the handshake
          vif.tvalid <= 1'b1;
          vif.tdata  <= frame.beats[index];
          vif.tlast  <= frame.last[index];
          vif.tid    <= (index == 0 || !frame.scramble_tid) ? 8'(frame.tid) : 8'($urandom);
          vif.tuser  <= 1'($urandom);
          forever begin
            @(posedge vif.clk);
            if (frame_generation != generation || vif.tready === 1'b1) break;
          end
          if (frame_generation != generation) break;

          // Accepted, valid drops only where a gap follows
          if (index == 0) frame.first_cycle = cycle;
          if (!any_beat) first_beat_cycle = cycle;
          any_beat = 1'b1;
          frame.accepted++;
          beats_accepted++;
          progress();
        end

        if (frame_generation == generation) begin
          frame.done = 1'b1;
          frame.last_cycle = cycle;
          void'(frames.pop_front());
        end
      end
    endtask

  endclass

  // ===========================================================================
  // Output stream sink
  // ===========================================================================

  class nyl_out_frame;
    int tid;
    nyl_beat_t beats[$];
    bit pass;
    bit tid_changed;
    bit user_early;
    longint unsigned first_cycle;
    longint unsigned end_cycle;
  endclass

  class nyl_axis_sink;

    virtual nyl_axis_if vif;
    int ready_percent = 100;
    bit hold;
    // The test drives m_axis_tready itself
    bit manual;
    // Beats that may still be taken while credits are in use
    bit use_credits;
    int credits;
    nyl_out_frame frames[$];
    nyl_out_frame current;
    // Beat shown in the last sampled cycle
    bit shown_valid;
    bit shown_last;
    int shown_tid;
    longint unsigned beats_taken;
    longint unsigned frames_taken;
    // Hold ready low once this many beats of a frame are taken
    int stop_at_beat = -1;
    // Per tag, for the frame last shown: beats presented, first cycle a beat
    // was shown and first cycle its full-length TLAST beat was shown
    int presented[256];
    longint first_shown[256];
    longint last_shown[256];
    // Per tag, the first cycle each presented beat of that frame was shown
    longint shown_cycles[256][$];
    bit held;

    function new(virtual nyl_axis_if vif_handle);
      vif = vif_handle;
      foreach (first_shown[tag]) begin
        first_shown[tag] = -1;
        last_shown[tag]  = -1;
      end
    endfunction

    function void flush();
      frames.delete();
      current = null;
      shown_valid = 1'b0;
      held = 1'b0;
    endfunction

    // Beats of the current frame taken so far
    function int taken_in_frame();
      return (current == null) ? 0 : current.beats.size();
    endfunction

    function bit mid_frame();
      return current != null;
    endfunction

    task run();
      vif.tready <= 1'b0;
      forever begin
        bit ready;
        @(posedge vif.clk);

        // Sample
        shown_valid = vif.tvalid === 1'b1;
        shown_last  = vif.tlast === 1'b1;
        shown_tid   = int'(vif.tid);

        // A new beat is one not held from the last cycle. An early-close beat
        // (TLAST, zero data, pass flag clear) counts as neither.
        if (vif.tvalid === 1'b1 && !held &&
            !(vif.tlast === 1'b1 && vif.tdata == '0 && vif.tuser !== 1'b1)) begin
          if (current == null) begin
            presented[shown_tid] = 0;
            first_shown[shown_tid] = longint'(cycle);
            shown_cycles[shown_tid].delete();
          end
          presented[shown_tid]++;
          shown_cycles[shown_tid].push_back(longint'(cycle));
          if (vif.tlast === 1'b1) last_shown[shown_tid] = longint'(cycle);
        end
        held = vif.tvalid === 1'b1 && vif.tready !== 1'b1;

        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          if (current == null) begin
            current = new();
            current.tid = int'(vif.tid);
            current.first_cycle = cycle;
          end else if (int'(vif.tid) != current.tid) begin
            current.tid_changed = 1'b1;
          end
          current.beats.push_back(vif.tdata);
          if (!vif.tlast && vif.tuser) current.user_early = 1'b1;
          beats_taken++;
          if (use_credits && credits > 0) credits--;
          progress();
          if (vif.tlast) begin
            current.pass = vif.tuser;
            current.end_cycle = cycle;
            frames.push_back(current);
            frames_taken++;
            current = null;
          end
        end

        // Ready for the next cycle
        if (hold) ready = 1'b0;
        else if (stop_at_beat >= 0 && taken_in_frame() >= stop_at_beat) ready = 1'b0;
        else if (use_credits) ready = credits > 0;
        else if (ready_percent >= 100) ready = 1'b1;
        else ready = $urandom_range(99) < ready_percent;
        if (!manual) vif.tready <= ready;
      end
    endtask

  endclass

  // ===========================================================================
  // Internal hand-over monitor
  // ===========================================================================

  class nyl_probe;

    virtual nyl_probe_if vif;
    virtual nyl_axis_if in_vif;
    virtual nyl_apb_if apb_vif;
    virtual nyl_ctrl_if ctrl;
    // Last cycle of each event per tag, -1 before the first
    longint core_take[256];
    longint out_take[256];
    longint pushed[256];
    longint unsigned pushes;
    int banks_in_use;
    // Input back to back: TLAST taken with a bank free, then the next beat shown
    bit last_with_free_bank;
    int back_to_back_checked;
    int back_to_back_lost;
    bit watch_input;
    // Queue occupancy from accepted submits, pops and pushes
    int outstanding;
    int records;
    // At the last SUBMIT and CPL_POP access: occupancy, refusal, a push in that cycle
    int submit_outstanding;
    bit submit_refused;
    bit submit_met_push;
    int pop_records;
    bit pop_refused;
    bit pop_met_push;
    int pops_met_push;
    int submits_met_push;
    int pushes_at_access;
    bit access_open;
    bit submit_pending;
    bit pop_pending;
    // Cycles the first beat waited after a TLAST beat taken with a bank free
    int back_to_back_cycles;
    bit back_to_back_waiting;

    function new(virtual nyl_probe_if vif_handle, virtual nyl_axis_if in_handle,
                 virtual nyl_apb_if apb_handle, virtual nyl_ctrl_if ctrl_handle);
      vif = vif_handle;
      in_vif = in_handle;
      apb_vif = apb_handle;
      ctrl = ctrl_handle;
      foreach (core_take[tag]) begin
        core_take[tag] = -1;
        out_take[tag]  = -1;
        pushed[tag]    = -1;
      end
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (ctrl.rst_n !== 1'b1) begin
          banks_in_use = 0;
          last_with_free_bank = 1'b0;
          outstanding = 0;
          records = 0;
          access_open = 1'b0;
          submit_pending = 1'b0;
          pop_pending = 1'b0;
          continue;
        end
        check_queues();

        // Every frame shown right after a TLAST taken with a bank free is a
        // job waiting, so it must be taken in that cycle
        if (last_with_free_bank && in_vif.tvalid === 1'b1) begin
          back_to_back_checked++;
          if (in_vif.tready !== 1'b1) begin
            back_to_back_lost++;
            back_to_back_waiting = 1'b1;
            if (watch_input) note("input frame held after a TLAST beat with a bank free");
          end
        end else if (back_to_back_waiting) begin
          back_to_back_cycles++;
          if (in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1) back_to_back_waiting = 1'b0;
        end
        last_with_free_bank = in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1 &&
            in_vif.tlast === 1'b1 && banks_in_use < 2;

        if (vif.core_take === 1'b1) core_take[vif.core_take_tag] = longint'(cycle);
        if (vif.out_take === 1'b1) out_take[vif.out_take_tag] = longint'(cycle);
        if (vif.cpl_push === 1'b1) begin
          pushed[vif.cpl_push_tag] = longint'(cycle);
          pushes++;
        end
        banks_in_use += int'(vif.bank_claim === 1'b1) - int'(vif.bank_release === 1'b1);
      end
    endtask

    // A completion pushed in the cycle of a submit is seen first, and one
    // pushed in the cycle of a pop is kept behind the records already there.
    // The cycle of an access is its first access cycle, where the block
    // decides, and its response follows in the cycle that raises pready.
    function void check_queues();
      bit push;
      bit first;
      bit done;
      bit write;
      push = vif.cpl_push === 1'b1;
      first = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && !access_open;
      done = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1;
      write = apb_vif.pwrite === 1'b1 && apb_vif.pstrb == 4'hF;
      if (push) outstanding--;
      if (push && first) pushes_at_access++;

      if (first && write && apb_vif.paddr == RegSubmit) begin
        submit_pending = 1'b1;
        submit_outstanding = outstanding;
        submit_met_push = push;
        if (push && outstanding == JobDepth - 1) submits_met_push++;
      end
      if (first && write && apb_vif.paddr == RegCplPop) begin
        pop_pending = 1'b1;
        pop_records = records;
        pop_met_push = push;
        if (push && records == 0) pops_met_push++;
      end

      if (done && submit_pending) begin
        submit_pending = 1'b0;
        submit_refused = apb_vif.pslverr === 1'b1;
        if (submit_outstanding >= JobDepth && !submit_refused)
          fail($sformatf("submit accepted with %0d jobs outstanding", submit_outstanding));
        if (!submit_refused) outstanding++;
      end
      if (done && pop_pending) begin
        pop_pending = 1'b0;
        pop_refused = apb_vif.pslverr === 1'b1;
        if (pop_records == 0 && !pop_refused)
          fail(pop_met_push ? "pop removed a record pushed in the same cycle" :
                              "pop of an empty completion queue accepted");
        if (pop_records != 0 && pop_refused)
          fail($sformatf("pop refused with %0d records queued", pop_records));
        if (!pop_refused) records--;
      end

      if (push) records++;
      access_open = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 &&
          apb_vif.pready !== 1'b1;
    endfunction

  endclass

  // ===========================================================================
  // Job and its expected outcome
  // ===========================================================================

  typedef enum int {
    ExpectModel,
    ExpectAborted,
    ExpectInputError,
    ExpectAnyAbort,
    ExpectParity,
    ExpectAbortWindow
  } nyl_expect_e;

  // Job state seen from the ports and the hand-overs, in order
  typedef enum int {
    JobQueued,
    JobLoading,
    JobReady,
    JobDecoding,
    JobOutput,
    JobShown,
    JobLast,
    JobDone
  } nyl_job_state_e;

  // Early-close rule of an aborted job
  localparam int EarlyNone = -2;
  localparam int EarlyAny = -1;

  class nyl_job;
    nyl_job_cfg cfg;
    nyl_code code;
    byte unsigned payload[$];
    bit codeword[];
    // Information part is an encoded payload with a good CRC
    bit true_info;
    bit must_crc_fail;
    nyl_beat_t beats[$];
    nyl_result result;
    nyl_expect_e expect_kind;
    int early_beats;
    // Extra real beats an early close may carry beyond early_beats
    int early_slack;
    // Memory code of an expected parity error
    int memory;
    // States the job may have been in when an abort took effect
    nyl_job_state_e abort_from;
    nyl_job_state_e abort_to;
    // First access cycle of the first abort that named the job, -1 before
    longint abort_cycle = -1;
    string label;
    // Observed
    bit completed;
    int status;
    bit late;
    longint unsigned submit_cycle;
    longint unsigned complete_cycle;
    longint unsigned frame_end_cycle;
    nyl_in_frame in_frame;

    function new();
      cfg = new();
      expect_kind = ExpectModel;
      early_beats = EarlyNone;
      label = "";
    endfunction

    function string describe();
      string text;
      text = $sformatf("tag %0d %s", cfg.tag, label);
      if (result != null) text = {text, " model ", result.describe()};
      return text;
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard and completion poller
  // ===========================================================================

  class nyl_scoreboard;

    nyl_apb_bfm apb;
    nyl_axis_sink sink;
    nyl_job pending[$];
    nyl_job done[$];
    bit polling;
    bit poll_busy;
    int poll_gap = 8;
    // Tight polling, for cycle measurements
    bit eager;
    // LATE_ABORT seen on a job whose abort timing was free
    bit late_seen;
    longint unsigned frame_wait = 400;
    // Scenario counts
    int status_seen[8];
    int early_closes;

    function new(nyl_apb_bfm apb_handle, nyl_axis_sink sink_handle);
      apb  = apb_handle;
      sink = sink_handle;
    endfunction

    function void expect_job(nyl_job job);
      pending.push_back(job);
    endfunction

    function bit outstanding_tag(int tag);
      foreach (pending[index]) if (pending[index].cfg.tag == tag) return 1'b1;
      return 1'b0;
    endfunction

    function nyl_job find(int tag);
      foreach (pending[index]) if (pending[index].cfg.tag == tag) return pending[index];
      return null;
    endfunction

    task stop();
      polling = 1'b0;
      while (poll_busy) @(posedge apb.vif.clk);
    endtask

    task run();
      forever begin
        bit [31:0] head0;
        bit [31:0] head1;
        bit [31:0] unused;
        bit slverr;
        longint unsigned seen;
        if (!polling) begin
          @(posedge apb.vif.clk);
          continue;
        end
        poll_busy = 1'b1;
        apb.read(RegCplHead0, head0, slverr);
        seen = cycle;
        if (slverr) fail("CPL_HEAD0 read refused");
        if (head0[31]) begin
          apb.read(RegCplHead1, head1, slverr);
          if (slverr) fail("CPL_HEAD1 read refused");
          apb.write(RegCplPop, $urandom, slverr);
          if (slverr) fail("pop of a non-empty completion queue refused");
          progress();
          check(head0, head1, seen);
        end
        poll_busy = 1'b0;
        if (!head0[31] && !eager) repeat ($urandom_range(poll_gap)) @(posedge apb.vif.clk);
      end
    endtask

    // Next output frame of a tag, waiting a little when it is still streaming
    task take_frame(int tag, bit required, longint unsigned seen, output nyl_out_frame frame);
      longint unsigned deadline;
      frame = null;
      deadline = cycle + frame_wait;
      while (cycle < deadline) begin
        if (sink.frames.size() != 0) begin
          if (sink.frames[0].tid == tag) frame = sink.frames.pop_front();
          break;
        end
        if (!required && !(sink.current != null && sink.current.tid == tag)) break;
        @(posedge apb.vif.clk);
      end
      if (frame != null && frame.end_cycle > seen)
        fail($sformatf(
             "tag %0d: completion visible at cycle %0d, before its frame ended at %0d",
             tag,
             seen,
             frame.end_cycle
             ));
    endtask

    task check(bit [31:0] head0, bit [31:0] head1, longint unsigned seen);
      nyl_job job;
      nyl_out_frame frame;
      int tag;
      int status;
      int memory;
      int iterations;
      int unsat;
      bit full;
      bit required;
      tag        = int'(head0[7:0]);
      status     = int'(head0[10:8]);
      memory     = int'(head0[14:12]);
      iterations = int'(head0[23:16]);
      unsat      = int'(head1[12:0]);
      note($sformatf(
           "completion tag %0d status %0d iterations %0d unsat %0d memory %0d",
           tag,
           status,
           iterations,
           unsat,
           memory
           ));
      if (pending.size() == 0) begin
        fail($sformatf("completion of tag %0d with no job outstanding", tag));
        return;
      end
      job = pending.pop_front();
      job.completed = 1'b1;
      job.status = status;
      status_seen[status[2:0]]++;
      job.complete_cycle = seen;
      done.push_back(job);
      if (tag != job.cfg.tag) begin
        fail($sformatf(
             "completion of tag %0d, expected tag %0d next (%s)", tag, job.cfg.tag, job.describe()
             ));
        return;
      end

      if (status == int'(DecParityError) && job.expect_kind != ExpectParity)
        fail($sformatf("tag %0d: PARITY_ERROR without an injected fault", tag));

      case (job.expect_kind)
        ExpectModel: begin
          expect_fields(job, int'(job.result.status), job.result.iterations, job.result.unsat,
                        status, iterations, unsat, memory);
          full = 1'b1;
        end
        ExpectInputError: begin
          expect_fields(job, int'(DecInputError), 0, 0, status, iterations, unsat, memory);
          full = 1'b0;
        end
        ExpectAborted: begin
          expect_fields(job, int'(DecAborted), 0, 0, status, iterations, unsat, memory);
          full = 1'b0;
        end
        ExpectParity: begin
          expect_fields(job, int'(DecParityError), 0, 0, status, iterations, unsat, memory,
                        job.memory);
          full = 1'b0;
        end
        ExpectAbortWindow: begin
          // ABORTED before the output takes the TLAST beat, the decode status from then on
          if (!abort_late(job)) begin
            close_in_time(job);
            expect_fields(job, int'(DecAborted), 0, 0, status, iterations, unsat, memory);
            full = 1'b0;
          end else begin
            expect_fields(job, int'(job.result.status), job.result.iterations, job.result.unsat,
                          status, iterations, unsat, memory);
            full = 1'b1;
            job.late = 1'b1;
          end
        end
        default: begin
          // Abort with free timing, judged by its access cycle where it is known
          if (job.abort_cycle >= 0 ? !abort_late(job) : status == int'(DecAborted)) begin
            if (job.abort_cycle >= 0) close_in_time(job);
            expect_fields(job, int'(DecAborted), 0, 0, status, iterations, unsat, memory);
            full = 1'b0;
          end else begin
            expect_fields(job, int'(job.result.status), job.result.iterations, job.result.unsat,
                          status, iterations, unsat, memory);
            full = 1'b1;
            job.late = 1'b1;
            late_seen = 1'b1;
          end
        end
      endcase

      // Output frame
      if (full) begin
        take_frame(tag, 1'b1, seen, frame);
        if (frame == null) fail($sformatf("no output frame for %s", job.describe()));
        else check_full_frame(job, frame, status);
      end else begin
        required = job.expect_kind != ExpectInputError && job.early_beats >= 0;
        if (job.expect_kind == ExpectAbortWindow) required = job.early_beats > 0;
        take_frame(tag, required, seen, frame);
        if (frame != null) begin
          if (job.expect_kind == ExpectInputError || job.early_beats == EarlyNone)
            fail($sformatf(
                 "output frame of %0d beats for a job with no output (%s)",
                 frame.beats.size(),
                 job.describe()
                 ));
          else check_early_frame(job, frame);
        end else if (required) begin
          fail($sformatf("no early-closed frame for %s", job.describe()));
        end
      end
    endtask

    // The output takes the TLAST beat in the cycle before the beat is first
    // shown, and an abort whose access cycle is in that cycle or later is too
    // late. A job whose TLAST beat was never shown was therefore aborted in
    // time, and its frame must have been closed early.
    function bit abort_late(nyl_job job);
      longint shown;
      shown = sink.last_shown[job.cfg.tag];
      if (shown < longint'(job.submit_cycle)) return 1'b0;
      return job.abort_cycle >= shown - 1;
    endfunction

    // The output takes a beat in the cycle before it is first shown, and a
    // beat taken in the abort's access cycle is still shown. The early close
    // therefore carries exactly the beats first shown up to the cycle after
    // the access cycle, and no frame is sent when there are none.
    function void close_in_time(nyl_job job);
      int tag;
      int count;
      tag = job.cfg.tag;
      count = 0;
      if (sink.first_shown[tag] >= longint'(job.submit_cycle))
        foreach (sink.shown_cycles[tag][index])
        if (sink.shown_cycles[tag][index] <= job.abort_cycle + 1) count++;
      job.early_beats = (count > 0) ? count : EarlyNone;
      job.early_slack = 0;
    endfunction

    function void expect_fields(nyl_job job, int status, int iterations, int unsat, int got_status,
                                int got_iterations, int got_unsat, int got_memory, int memory = 0);
      if (got_status != status || got_iterations != iterations || got_unsat != unsat ||
          got_memory != memory)
        fail($sformatf(
             "tag %0d: completion status %0d iterations %0d unsat %0d memory %0d, expected status %0d iterations %0d unsat %0d memory %0d (%s)",
             job.cfg.tag,
             got_status,
             got_iterations,
             got_unsat,
             got_memory,
             status,
             iterations,
             unsat,
             memory,
             job.describe()
             ));
    endfunction

    function void check_frame_shape(nyl_job job, nyl_out_frame frame);
      if (frame.tid_changed) fail($sformatf("tag %0d: TID changed inside a frame", job.cfg.tag));
      if (frame.user_early)
        fail($sformatf("tag %0d: TUSER set on a beat before TLAST", job.cfg.tag));
    endfunction

    function void check_full_frame(nyl_job job, nyl_out_frame frame, int status);
      int columns;
      int wrong;
      nyl_beat_t info[$];
      columns = job.code.info_cols();
      job.frame_end_cycle = frame.end_cycle;
      check_frame_shape(job, frame);
      if (frame.beats.size() != columns) begin
        fail($sformatf(
             "tag %0d: frame of %0d beats, expected %0d", job.cfg.tag, frame.beats.size(), columns
             ));
        return;
      end
      wrong = 0;
      foreach (frame.beats[column])
      if (frame.beats[column] != job.result.payload[column]) begin
        if (wrong < 3)
          fail($sformatf(
               "tag %0d: beat %0d differs from the model in %0d lanes",
               job.cfg.tag,
               column,
               nyl_popcount(
                   frame.beats[column] ^ job.result.payload[column]
               )
               ));
        wrong++;
      end
      if (frame.pass != job.result.pass)
        fail($sformatf("tag %0d: pass flag %0d, model %0d", job.cfg.tag, frame.pass, job.result.pass
             ));
      if (frame.pass && status != int'(DecSuccess))
        fail($sformatf("tag %0d: pass flag set with status %0d", job.cfg.tag, status));
      if (status == int'(DecSuccess) && !frame.pass)
        fail($sformatf("tag %0d: SUCCESS without the pass flag", job.cfg.tag));
      if (job.must_crc_fail && (status != int'(DecCrcFail) || frame.pass))
        fail($sformatf(
             "tag %0d: crafted miscorrection ended status %0d pass %0d, not CRC_FAIL",
             job.cfg.tag,
             status,
             frame.pass
             ));

      // Success invariant, on the streamed bits
      if (status == int'(DecSuccess) || frame.pass) begin
        if (!stream_crc_ok(job.code.z, frame.beats))
          fail($sformatf("tag %0d: success with a CRC that does not match the stream", job.cfg.tag
               ));
        if (nyl_syndrome_weight(job.code, job.result.hard) != 0)
          fail($sformatf("tag %0d: success but the decoded word has a nonzero syndrome", job.cfg.tag
               ));
        nyl_bits_to_beats(job.code, job.result.hard, 0, columns, info);
        foreach (info[column])
        if (info[column] != frame.beats[column]) begin
          fail($sformatf(
               "tag %0d: stream differs from the decoded word at beat %0d", job.cfg.tag, column));
          break;
        end
        if (job.true_info) begin
          nyl_bits_to_beats(job.code, job.codeword, 0, columns, info);
          foreach (info[column])
          if (info[column] != frame.beats[column]) begin
            fail($sformatf("tag %0d: success with a payload that was not written", job.cfg.tag));
            break;
          end
        end
      end
    endfunction

    function void check_early_frame(nyl_job job, nyl_out_frame frame);
      int real_beats;
      early_closes++;
      check_frame_shape(job, frame);
      real_beats = frame.beats.size() - 1;
      if (frame.beats.size() > job.code.info_cols())
        fail($sformatf("tag %0d: early-closed frame of %0d beats", job.cfg.tag, frame.beats.size()
             ));
      if (job.early_beats >= 0 &&
          (real_beats < job.early_beats || real_beats > job.early_beats + job.early_slack))
        fail($sformatf(
             "tag %0d: early close after %0d beats, expected %0d to %0d",
             job.cfg.tag,
             real_beats,
             job.early_beats,
             job.early_beats + job.early_slack
             ));
      if (frame.beats[$] != '0 || frame.pass)
        fail($sformatf("tag %0d: closing beat carries data or the pass flag", job.cfg.tag));
      if (job.expect_kind == ExpectAbortWindow && real_beats == 0)
        fail($sformatf("tag %0d: frame closed before any beat was presented", job.cfg.tag));
      for (int column = 0; column < real_beats && column < job.code.info_cols(); column++)
      if (frame.beats[column] != job.result.payload[column]) begin
        fail($sformatf(
             "tag %0d: early-closed frame beat %0d differs from the model", job.cfg.tag, column));
        break;
      end
    endfunction

  endclass

  // ===========================================================================
  // Test environment
  // ===========================================================================

  class nyl_env;

    virtual nyl_ctrl_if ctrl;
    nyl_apb_bfm apb;
    nyl_axis_source source;
    nyl_axis_sink sink;
    nyl_scoreboard board;
    nyl_probe probe;

    // Build
    int lanes;
    bit ed_built;
    bit soft_built;

    // Run
    string test_name;
    int unsigned seed;
    int count_override;
    string case_dir;

    // Model
    nyl_random random;
    nyl_encoder encoder;
    nyl_nand channel;
    nyl_ref_decoder decoder;
    nyl_code codes[string];
    nyl_code slot_code[NumSlots];

    // Register shadows
    bit fenced[256];
    int next_tag;
    bit [31:0] irq_enable;
    bit [31:0] expect_err;
    bit [31:0] allow_err;
    bit staged_valid;
    bit [31:0] staged[4];
    // First access cycle of the last ABORT write
    longint unsigned abort_cycle;
    // Clock edges since rst_n last rose, held past the table clearing
    int reset_edges;

    function new(virtual nyl_ctrl_if ctrl_handle, virtual nyl_apb_if apb_handle,
                 virtual nyl_axis_if in_handle, virtual nyl_axis_if out_handle,
                 virtual nyl_probe_if probe_handle, int lanes_value, bit ed_value,
                 bit soft_value);
      ctrl = ctrl_handle;
      apb = new(apb_handle);
      source = new(in_handle);
      sink = new(out_handle);
      probe = new(probe_handle, in_handle, apb_handle, ctrl_handle);
      board = new(apb, sink);
      lanes = lanes_value;
      ed_built = ed_value;
      soft_built = soft_value;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("COUNT=%d", count_override)) count_override = 0;
      if (!$value$plusargs("CASES=%s", case_dir)) case_dir = "dv/tests/cases";
      random   = new(seed);
      channel  = new(seed ^ 32'h5EED_0001);
      encoder  = new();
      decoder  = new();
      next_tag = int'(random.next() % 256);
    endfunction

    function int count(int default_count);
      return (count_override > 0) ? count_override : default_count;
    endfunction

    task start();
      apb.idle();
      fork
        source.run();
        sink.run();
        board.run();
        count_reset_edges();
`ifndef NYL_NETLIST
        probe.run();
`endif
      join_none
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(posedge ctrl.clk);
    endtask

    // =========================================================================
    // Reset
    // =========================================================================

    // Assert between clock edges, hold, release between edges
    task reset_pulse(int cycles);
      #0.7;
      ctrl.rst_n <= 1'b0;
      repeat (cycles) @(posedge ctrl.clk);
      #0.9;
      ctrl.rst_n <= 1'b1;
    endtask

    task count_reset_edges();
      forever begin
        @(posedge ctrl.clk);
        if (ctrl.rst_n !== 1'b1) reset_edges = 0;
        else if (reset_edges <= CtClearCycles + 2) reset_edges++;
      end
    endtask

    // Poll QUEUE_STATUS until the code table clearing after the last reset
    // is over. Returns at once when the reset is older than the clearing.
    task wait_table_clear();
      bit [31:0] data;
      longint unsigned start;
      start = cycle;
      while (reset_edges <= CtClearCycles + 1) begin
        read(RegQueueStatus, data);
        if (!data[QueueCtClearing]) break;
        if (cycle - start > CtClearCycles + 16) begin
          fail("code table clearing still shown after its cycles");
          break;
        end
      end
    endtask

    // Forget everything the block forgets in a reset
    function void forget_state();
      source.flush();
      sink.flush();
      board.pending.delete();
      foreach (fenced[tag]) fenced[tag] = 1'b0;
      foreach (slot_code[slot]) slot_code[slot] = null;
      irq_enable = '0;
      expect_err = '0;
      allow_err = '0;
      staged_valid = 1'b0;
    endfunction

    // =========================================================================
    // Registers
    // =========================================================================

    task read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      apb.read(addr, data, slverr);
      if (slverr) fail($sformatf("read of 0x%03h refused", addr));
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      apb.write(addr, data, slverr);
      if (slverr) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
    endtask

    // Refused write that must set one sticky bit
    task write_refused(bit [11:0] addr, bit [31:0] data, int err_bit, bit [3:0] strb = 4'hF);
      bit slverr;
      apb.write(addr, data, slverr, strb);
      if (!slverr)
        fail($sformatf(
             "write of 0x%08h to 0x%03h (strobe %b) accepted, expected %s refusal",
             data,
             addr,
             strb,
             ErrNames[err_bit]
             ));
      expect_err[err_bit] = 1'b1;
    endtask

    task read_refused(bit [11:0] addr);
      bit slverr;
      bit [31:0] data;
      apb.read(addr, data, slverr);
      if (!slverr) fail($sformatf("read of unmapped 0x%03h accepted", addr));
      expect_err[ErrBadAccess] = 1'b1;
    endtask

    task expect_read(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) != (value & mask))
        fail($sformatf(
             "%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
             what,
             addr,
             data,
             value,
             mask
             ));
    endtask

    // Sticky errors must be exactly the expected ones, then clear them
    task check_errors(string where);
      bit [31:0] data;
      read(RegErrStatus, data);
      if ((data & expect_err) != expect_err)
        fail($sformatf(
             "%s: ERR_STATUS %s, missing %s", where, err_names(data), err_names(expect_err & ~data)
             ));
      if ((data & ~(expect_err | allow_err)) != 0)
        fail($sformatf(
             "%s: ERR_STATUS %s, unexpected %s",
             where,
             err_names(
                 data
             ),
             err_names(
                 data & ~(expect_err | allow_err)
             )
             ));
      if (data != 0) write(RegErrStatus, data);
      expect_err = '0;
      allow_err  = '0;
    endtask

    // Interrupt level against IRQ_STATUS and IRQ_ENABLE, read while stable
    task check_irq(string where);
      bit [31:0] first;
      bit [31:0] second;
      bit expected;
      bit level;
      bit polling;

      // Park the poller so no pop lands between the reads
      polling = board.polling;
      board.stop();
      repeat (8) begin
        read(RegIrqStatus, first);
        read(RegIrqStatus, second);
        level = ctrl.irq;
        if (first == second) break;
      end
      board.polling = polling;
      if (first != second) begin
        note($sformatf("%s: IRQ_STATUS kept changing, interrupt not compared", where));
        return;
      end
      expected = |(second[1:0] & irq_enable[1:0]);
      if (level !== expected)
        fail($sformatf(
             "%s: irq %b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h",
             where,
             level,
             second,
             irq_enable
             ));
    endtask

    task set_irq_enable(bit [1:0] value);
      write(RegIrqEnable, {30'b0, value});
      irq_enable = {30'b0, value};
    endtask

    task check_queue_status(int outstanding, int records, string where);
      bit [31:0] data;
      read(RegQueueStatus, data);
      if (int'(data[4:0]) != outstanding || int'(data[12:8]) != records ||
          data[16] != (outstanding == JobDepth) || data[17] != (records == 0))
        fail($sformatf(
             "%s: QUEUE_STATUS 0x%08h, expected %0d outstanding, %0d records, full %0d, empty %0d",
             where,
             data,
             outstanding,
             records,
             outstanding == JobDepth,
             records == 0
             ));
    endtask

    // =========================================================================
    // Codes
    // =========================================================================

    function nyl_code code(string name);
      nyl_code loaded;
      if (codes.exists(name)) return codes[name];
      loaded = new();
      if (!loaded.load({case_dir, "/", name, ".code"}, {case_dir, "/", name, ".ainv"})) begin
        fail($sformatf("cannot load code %s from %s", name, case_dir));
        finish_test();
      end
      if (loaded.z != lanes) begin
        fail($sformatf("code %s has Z %0d, the build has %0d lanes", name, loaded.z, lanes));
        finish_test();
      end

      // Operating points are looked up by this name, not by the file path
      loaded.name = name;
      codes[name] = loaded;
      return loaded;
    endfunction

    function string main_code_name();
      return (lanes == 256) ? "default" : "small";
    endfunction

    function string hazard_code_name();
      return (lanes == 256) ? "hazard" : "small_hazard";
    endfunction

    function bit [31:0] degree_word(nyl_code code, int word);
      bit [31:0] data;
      data = '0;
      for (int k = 0; k < 5; k++)
      if (5 * word + k < code.rows) data[6*k+:6] = 6'(code.degrees[5*word+k]);
      return data;
    endfunction

    function bit [31:0] header_word(nyl_code code, bit valid);
      return {valid, 15'b0, 8'(code.cols), 3'b0, 5'(code.rows)};
    endfunction

    task load_code(int slot, nyl_code code);
      wait_table_clear();
      write(reg_code_cfg(slot), header_word(code, 1'b0));
      for (int word = 0; word < 4; word++) write(reg_code_deg(slot, word), degree_word(code, word));
      write(RegCtAddr, {14'b0, 2'(slot), 16'b0});
      for (int index = 0; index < code.num_edges(); index++)
        write(RegCtData, {16'b0, 8'(code.edge_shift[index]), 8'(code.edge_column[index])});
      write(reg_code_cfg(slot), header_word(code, 1'b1));
      slot_code[slot] = code;
      note($sformatf("code %s loaded into slot %0d", code.name, slot));
    endtask

    // =========================================================================
    // Jobs
    // =========================================================================

    function nyl_job new_job(int slot, bit corrupt_crc = 1'b0);
      nyl_job job;
      job = new();
      job.code = slot_code[slot];
      if (job.code == null) begin
        fail($sformatf("no code in slot %0d", slot));
        finish_test();
      end
      job.cfg.code_slot = slot;
      random.fill_bytes(job.code.payload_bytes(), job.payload);
      encoder.encode(job.code, job.payload, corrupt_crc, job.codeword);
      job.true_info = !corrupt_crc;
      job.must_crc_fail = corrupt_crc;
      return job;
    endfunction

    // Sense planes through the NAND page model
    function void add_noise(nyl_job job, real ber);
      channel.set_raw_ber(ber);
      channel.read(job.code, job.codeword, job.cfg.planes, job.beats);
    endfunction

    // Hard read with exactly count bit errors
    function void add_flips(nyl_job job, int count);
      bit word[];
      int position;
      word = job.codeword;
      for (int index = 0; index < count; index++) begin
        do
        position = int'(random.next() % word.size());
        while (word[position] != job.codeword[position]);
        word[position] = !word[position];
      end
      job.cfg.planes = 1;
      nyl_bits_to_beats(job.code, word, 0, job.code.cols, job.beats);
    endfunction

    function void predict(nyl_job job);
      job.result = decoder.decode(job.code, job.cfg, job.beats);
    endfunction

    // Noisy job with its model outcome
    function nyl_job make_job(int slot, real ber, int limit = 20, string label = "");
      nyl_job job;
      job = new_job(slot);
      job.cfg.limit = limit;
      job.label = label;
      add_noise(job, ber);
      predict(job);
      return job;
    endfunction

    function int alloc_tag();
      int tag;
      for (int tries = 0; tries < 256; tries++) begin
        tag = next_tag;
        next_tag = (next_tag + 1) % 256;
        if (!fenced[tag] && !board.outstanding_tag(tag)) return tag;
      end
      fail("no free tag");
      return 0;
    endfunction

    task stage(nyl_job job);
      bit [31:0] words[4];
      words[0] = {
        12'b0,
        4'(job.cfg.stall_window),
        8'(job.cfg.limit),
        job.cfg.ed_enable,
        3'(job.cfg.offset),
        2'(job.cfg.planes),
        2'(job.cfg.code_slot)
      };
      for (int k = 0; k < 4; k++) begin
        words[1][8*k+:8] = job.cfg.llr[k];
        words[2][8*k+:8] = job.cfg.llr[k+4];
        words[3][8*k+:8] = {1'b0, 7'(job.cfg.threshold[k])};
      end
      for (int index = 0; index < 4; index++)
        if (!staged_valid || staged[index] != words[index]) begin
          write(RegJobCfg + 12'(4 * index), words[index]);
          staged[index] = words[index];
        end
      staged_valid = 1'b1;
    endtask

    // Submit that must be accepted; the tag is chosen when it is negative
    task submit(nyl_job job, int tag = -1);
      bit slverr;
      job.cfg.tag = (tag >= 0) ? tag : alloc_tag();
      wait_table_clear();
      stage(job);
      apb.write(RegSubmit, {24'($urandom), 8'(job.cfg.tag)}, slverr);
      if (slverr) begin
        fail($sformatf("submit refused: %s", job.describe()));
        return;
      end
      job.submit_cycle = cycle;
      board.expect_job(job);
    endtask

    // Submit that must be refused with one sticky bit
    task submit_refused(nyl_job job, int tag, int err_bit);
      bit slverr;
      job.cfg.tag = tag;
      wait_table_clear();
      stage(job);
      apb.write(RegSubmit, {24'b0, 8'(tag)}, slverr);
      if (!slverr)
        fail($sformatf("submit of tag %0d accepted, expected %s", tag, ErrNames[err_bit]));
      expect_err[err_bit] = 1'b1;
    endtask

    function nyl_in_frame frame_of(nyl_job job, int tag = -1);
      nyl_in_frame frame;
      frame = new();
      frame.tid = (tag >= 0) ? tag : job.cfg.tag;
      foreach (job.beats[index]) begin
        frame.beats.push_back(job.beats[index]);
        frame.last.push_back(index == job.beats.size() - 1);
      end
      return frame;
    endfunction

    function void send(nyl_job job);
      job.in_frame = frame_of(job);
      source.push(job.in_frame);
    endfunction

    // Submit and stream a list, keeping at most window jobs outstanding
    task run_jobs(nyl_job jobs[$], int window = JobDepth);
      foreach (jobs[index]) begin
        while (board.pending.size() >= window) @(posedge ctrl.clk);
        submit(jobs[index]);
        send(jobs[index]);
      end
    endtask

    task wait_frames_sent();
      while (!source.idle()) @(posedge ctrl.clk);
    endtask

    task wait_idle(string where);
      while (board.pending.size() != 0 || !source.idle() || sink.mid_frame()) @(posedge ctrl.clk);
      wait_cycles(20);
      if (sink.frames.size() != 0)
        fail($sformatf(
             "%s: %0d output frames left over, first tag %0d",
             where,
             sink.frames.size(),
             sink.frames[0].tid
             ));
      sink.frames.delete();
    endtask

    task abort(int tag);
      abort_write({23'b0, 1'b0, 8'(tag)});
    endtask

    task abort_all();
      abort_write({23'b0, 1'b1, 8'($urandom)});
    endtask

    // An ABORT write is never refused, also when it finds no job
    task abort_write(bit [31:0] data);
      bit slverr;
      apb.write(RegAbort, data, slverr);
      abort_cycle = apb.access_cycle;
      if (slverr) fail($sformatf("ABORT write of 0x%03h completed with pslverr", data[8:0]));
    endtask

    // State of an outstanding job from what the ports and hand-overs have shown
    function nyl_job_state_e job_state(nyl_job job);
      int tag;
      longint since;
      tag   = job.cfg.tag;
      since = longint'(job.submit_cycle);
      if (probe.pushed[tag] >= since) return JobDone;
      if (sink.last_shown[tag] >= since) return JobLast;
      if (sink.first_shown[tag] >= since) return JobShown;
      if (probe.out_take[tag] >= since) return JobOutput;
      if (probe.core_take[tag] >= since) return JobDecoding;
      if (job.in_frame != null && job.in_frame.done) return JobReady;
      if (job.in_frame != null && job.in_frame.accepted > 0) return JobLoading;
      return JobQueued;
    endfunction

    task release_tag(int tag);
      write(RegTagRelease, {24'b0, 8'(tag)});
      fenced[tag] = 1'b0;
    endtask

    // =========================================================================
    // Start and end
    // =========================================================================

    task check_identity();
      bit [31:0] data;
      expect_read(RegId, '1, IdValue, "ID");
      read(RegCapability, data);
      if (int'(data[8:0]) != lanes || data[16] != ed_built || data[17] != soft_built)
        fail($sformatf(
             "CAPABILITY 0x%08h, build has %0d lanes, early decision %0d, soft %0d",
             data,
             lanes,
             ed_built,
             soft_built
             ));
      read(RegLimits, data);
      if (data[4:0] != 20 || data[15:8] != 152 || data[21:16] != 40 || data[28:24] != 16)
        fail($sformatf("LIMITS 0x%08h", data));
    endtask

    task begin_test();
      note($sformatf(
           "test %s seed %0d lanes %0d early decision %0d soft %0d",
           test_name,
           seed,
           lanes,
           ed_built,
           soft_built
           ));
      board.polling = 1'b1;
      set_irq_enable(2'b11);
      wait_table_clear();
    endtask

    task end_test();
      wait_idle("end of test");
      board.stop();
      check_queue_status(0, 0, "end of test");
      check_errors("end of test");
      check_irq("end of test");
      note($sformatf(
           "%0d jobs completed, %0d output frames, %0d input beats",
           board.done.size(),
           sink.frames_taken,
           source.beats_accepted
           ));
      for (
          nyl_decode_status_e status = DecSuccess; status <= DecInputError; status = status.next()
      ) begin
        $display("COVER status_%s %0d", status.name(), board.status_seen[status]);
        if (status == DecInputError) break;
      end
      $display("COVER early_close %0d", board.early_closes);
    endtask

    function void describe_pending();
      note($sformatf(
           "%0d jobs outstanding, %0d frames queued at the source, sink %s",
           board.pending.size(),
           source.frames.size(),
           sink.mid_frame() ? "inside a frame" : "between frames"
           ));
      foreach (board.pending[index])
      note($sformatf("  waiting: %s", board.pending[index].describe()));
    endfunction

  endclass

  `include "nyl_tb_tests_decode.svh"
  `include "nyl_tb_tests_control.svh"
  `include "nyl_tb_tests_reset.svh"
  `include "nyl_tb_tests_faults.svh"
  `include "nyl_tb_tests_soft.svh"
  `include "nyl_tb_tests_cover.svh"
  `include "nyl_tb_tests_review.svh"
  `include "nyl_tb_tests_table.svh"
  `include "nyl_tb_tests_release.svh"
  `include "nyl_tb_tests_meet.svh"
  `include "nyl_tb_tests_boundary.svh"
  `include "nyl_tb_tests_init.svh"
  `include "nyl_tb_tests_meet2.svh"

  // Every test is called from a class task of its own. Verilator inlines
  // package tasks into their caller, and one call site for every test made
  // a single coroutine that took the C++ compiler over half an hour.
  `define NYL_TEST_RUNNER(NAME, CALL) \
    class nyl_run_``NAME; \
      static task run(nyl_env env); \
        CALL; \
      endtask \
    endclass

  `NYL_TEST_RUNNER(smoke,          test_smoke(env))
  `NYL_TEST_RUNNER(accept_low,     test_accept(env, 0))
  `NYL_TEST_RUNNER(accept_mid,     test_accept(env, 1))
  `NYL_TEST_RUNNER(accept_high,    test_accept(env, 2))
  `NYL_TEST_RUNNER(corners,        test_corners(env))
  `NYL_TEST_RUNNER(stop_positions, test_stop_positions(env))
  `NYL_TEST_RUNNER(throughput,     test_throughput(env))
  `NYL_TEST_RUNNER(reduced_smoke,  test_reduced_smoke(env))
  `NYL_TEST_RUNNER(early_decision, test_early_decision(env))
  `NYL_TEST_RUNNER(soft,           test_soft(env))
  `NYL_TEST_RUNNER(fail_fast,      test_fail_fast(env))
  `NYL_TEST_RUNNER(framing,        test_framing(env))
  `NYL_TEST_RUNNER(abort,          test_abort(env))
  `NYL_TEST_RUNNER(queues,         test_queues(env))
  `NYL_TEST_RUNNER(reset,          test_reset(env))
  `NYL_TEST_RUNNER(parity,         test_parity(env))
  `NYL_TEST_RUNNER(soft_recovery,  test_soft_recovery(env))
  `NYL_TEST_RUNNER(low_rate,       test_low_rate(env))
  `NYL_TEST_RUNNER(soft_accept,    test_soft_accept(env))
  `NYL_TEST_RUNNER(abort_traffic,  test_abort_traffic(env))
  `NYL_TEST_RUNNER(code_writes,    test_code_writes(env))
  `NYL_TEST_RUNNER(queue_traffic,  test_queue_traffic(env))
  `NYL_TEST_RUNNER(reset_control,  test_reset_control(env))
  `NYL_TEST_RUNNER(abort_output,   test_abort_output(env))
  `NYL_TEST_RUNNER(slot0_write,    test_slot0_write(env))
  `NYL_TEST_RUNNER(parity_load,    test_parity_load(env))
  `NYL_TEST_RUNNER(limit_max,      test_limit_max(env))
  `NYL_TEST_RUNNER(abort_flush,    test_abort_flush(env))
  `NYL_TEST_RUNNER(bank_turn,      test_bank_turn(env))
  `NYL_TEST_RUNNER(abort_offered,  test_abort_offered(env))
  `NYL_TEST_RUNNER(abort_walk,     test_abort_walk(env))
  `NYL_TEST_RUNNER(partial_walk,   test_partial_walk(env))
  `NYL_TEST_RUNNER(walk_parity,    test_walk_parity(env))
  `NYL_TEST_RUNNER(table_entries,  test_table_entries(env))
  `NYL_TEST_RUNNER(probe_tid,      test_probe_tid(env))
  `NYL_TEST_RUNNER(apb_reset,      test_apb_reset(env))
  `NYL_TEST_RUNNER(code_limits,    test_code_limits(env))
  `NYL_TEST_RUNNER(irq_causes,     test_irq_causes(env))
  `NYL_TEST_RUNNER(full_queues,    test_full_queues(env))
  `NYL_TEST_RUNNER(submit_rules,   test_submit_rules(env))
  `NYL_TEST_RUNNER(bad_table,      test_bad_table(env))
  `NYL_TEST_RUNNER(reset_apb,      test_reset_apb(env))
  `NYL_TEST_RUNNER(repeat_columns, test_repeat_columns(env))
  `NYL_TEST_RUNNER(sticky_meet,    test_sticky_meet(env))
  `NYL_TEST_RUNNER(unfence_meet,   test_unfence_meet(env))
  `NYL_TEST_RUNNER(fence_meet,     test_fence_meet(env))
  `NYL_TEST_RUNNER(code_payload,   test_code_payload(env))
  `NYL_TEST_RUNNER(abort_boundary, test_abort_boundary(env))
  `NYL_TEST_RUNNER(abort_held,     test_abort_held(env))
  `NYL_TEST_RUNNER(table_clear,    test_table_clear(env))
  `NYL_TEST_RUNNER(clear_timing,   test_clear_timing(env))
  `NYL_TEST_RUNNER(copy_a_shift,   test_copy_a_shift(env))
  `NYL_TEST_RUNNER(parity_close_abort, test_parity_close_abort(env))
  `NYL_TEST_RUNNER(parity_drop_abort,  test_parity_drop_abort(env))
  `NYL_TEST_RUNNER(abort_repeat,   test_abort_repeat(env))
  `NYL_TEST_RUNNER(abort_repeat_fixed, test_abort_repeat(env, RepeatFixedDelay))
  `NYL_TEST_RUNNER(tag_reuse,      test_tag_reuse(env))

  `undef NYL_TEST_RUNNER

  // ===========================================================================
  // Test selection
  // ===========================================================================

`ifdef NYL_NETLIST
  // Tests that read no probe and inject no fault
  function automatic bit port_test(string name);
    case (name)
      "reduced_smoke", "corners", "stop_positions", "early_decision", "soft", "soft_recovery",
      "framing", "abort", "queues", "reset",
      "limit_max", "partial_walk", "probe_tid", "apb_reset", "code_limits", "bad_table",
      "reset_apb", "repeat_columns", "sticky_meet", "unfence_meet", "fence_meet",
      "code_payload", "table_clear", "clear_timing":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction
`endif

  task automatic run_test(nyl_env env);
`ifdef NYL_NETLIST
    // A netlist has no probes or fault hooks, so only tests that check at the
    // ports alone may run on it
    if (!port_test(env.test_name)) begin
      fail($sformatf("test %s needs the RTL build", env.test_name));
      return;
    end
`endif
    env.begin_test();
    case (env.test_name)
      "smoke":          nyl_run_smoke::run(env);
      "accept_low":     nyl_run_accept_low::run(env);
      "accept_mid":     nyl_run_accept_mid::run(env);
      "accept_high":    nyl_run_accept_high::run(env);
      "corners":        nyl_run_corners::run(env);
      "stop_positions": nyl_run_stop_positions::run(env);
      "throughput":     nyl_run_throughput::run(env);
      "reduced_smoke":  nyl_run_reduced_smoke::run(env);
      "early_decision": nyl_run_early_decision::run(env);
      "soft":           nyl_run_soft::run(env);
      "fail_fast":      nyl_run_fail_fast::run(env);
      "framing":        nyl_run_framing::run(env);
      "abort":          nyl_run_abort::run(env);
      "queues":         nyl_run_queues::run(env);
      "reset":          nyl_run_reset::run(env);
      "parity":         nyl_run_parity::run(env);
      "soft_recovery":  nyl_run_soft_recovery::run(env);
      "low_rate":       nyl_run_low_rate::run(env);
      "soft_accept":    nyl_run_soft_accept::run(env);
      "abort_traffic":  nyl_run_abort_traffic::run(env);
      "code_writes":    nyl_run_code_writes::run(env);
      "queue_traffic":  nyl_run_queue_traffic::run(env);
      "reset_control":  nyl_run_reset_control::run(env);
      "abort_output":   nyl_run_abort_output::run(env);
      "slot0_write":    nyl_run_slot0_write::run(env);
      "parity_load":    nyl_run_parity_load::run(env);
      "limit_max":      nyl_run_limit_max::run(env);
      "abort_flush":    nyl_run_abort_flush::run(env);
      "bank_turn":      nyl_run_bank_turn::run(env);
      "abort_offered":  nyl_run_abort_offered::run(env);
      "abort_walk":     nyl_run_abort_walk::run(env);
      "partial_walk":   nyl_run_partial_walk::run(env);
      "walk_parity":    nyl_run_walk_parity::run(env);
      "table_entries":  nyl_run_table_entries::run(env);
      "probe_tid":      nyl_run_probe_tid::run(env);
      "apb_reset":      nyl_run_apb_reset::run(env);
      "code_limits":    nyl_run_code_limits::run(env);
      "irq_causes":     nyl_run_irq_causes::run(env);
      "full_queues":    nyl_run_full_queues::run(env);
      "submit_rules":   nyl_run_submit_rules::run(env);
      "bad_table":      nyl_run_bad_table::run(env);
      "reset_apb":      nyl_run_reset_apb::run(env);
      "repeat_columns": nyl_run_repeat_columns::run(env);
      "sticky_meet":    nyl_run_sticky_meet::run(env);
      "unfence_meet":   nyl_run_unfence_meet::run(env);
      "fence_meet":     nyl_run_fence_meet::run(env);
      "code_payload":   nyl_run_code_payload::run(env);
      "abort_boundary": nyl_run_abort_boundary::run(env);
      "abort_held":     nyl_run_abort_held::run(env);
      "table_clear":    nyl_run_table_clear::run(env);
      "clear_timing":   nyl_run_clear_timing::run(env);
      "copy_a_shift":   nyl_run_copy_a_shift::run(env);
      "parity_close_abort": nyl_run_parity_close_abort::run(env);
      "parity_drop_abort":  nyl_run_parity_drop_abort::run(env);
      "abort_repeat":   nyl_run_abort_repeat::run(env);
      "abort_repeat_fixed": nyl_run_abort_repeat_fixed::run(env);
      "tag_reuse":      nyl_run_tag_reuse::run(env);
      default: begin
        fail($sformatf("unknown test %s", env.test_name));
        return;
      end
    endcase
    env.end_test();
  endtask

endpackage
