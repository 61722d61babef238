// ============================================================================
// opk_tb_reg_sweep.svh  Register map sweep and STATUS through a resynchronization
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int unsigned SweepEnd = 4096;
  localparam int unsigned MisalignedEnd = 12'h180;
  localparam int unsigned ResyncStatusLimit = 3000;

  string sweep_kind;
  int    sweep_core;

  // ==========================================================================
  // Hooks of the harness
  // ==========================================================================

  function automatic bit sweep_setup(string test, string words[$]);
    sweep_kind = "";
    sweep_core = -1;
    if (test == "regs_sweep") begin
      prog = make_random(1500, "", 0);
      sweep_kind = "sweep";
    end else if (words.size() == 3 && words[0] == "status" && words[1] == "resync" &&
                 words[2].len() == 2 && words[2][0] == "c") begin
      sweep_core = words[2].substr(1, 1).atoi();
      if (sweep_core < 0 || sweep_core >= int'(NumCores)) return 0;
      prog = make_random(1500, "", 0);
      single_fault("flip_wb", sweep_core, 100);
      sweep_kind = "resync";
    end else begin
      return 0;
    end
    return 1;
  endfunction

  function automatic bit sweep_forks();
    return sweep_kind != "";
  endfunction

  // ==========================================================================
  // Sweep
  // ==========================================================================

  // A write that leaves the block as it is: the held value of a read-write
  // register, zero to MODE, LOCK, COUNTER_CLEAR and FAULT_STATUS, all ones
  // elsewhere, which must be refused
  function automatic logic [31:0] neutral_value(logic [11:0] addr);
    tb_reg_t entry;
    entry = regs.info(addr);
    if (addr inside {RegMode, RegLock, RegCounterClear, RegFaultStatus}) return 32'h0;
    if (entry.kind == REG_RW) return regs.read(addr);
    return 32'hFFFF_FFFF;
  endfunction

  // A legal value that differs from the held one in every field bit. The
  // hang time keeps bit 11 set, so that no correct core outlasts it.
  function automatic logic [31:0] changed_value(logic [11:0] addr);
    logic [31:0] value;
    value = ~regs.read(addr) & regs.info(addr).mask;
    if (addr == RegEpochLen && (value == 0 || value > 32'd256)) value = (regs.read(addr) == 32'd7) ? 32'd9 : 32'd7;
    if (addr == RegHangTime) value = value | 32'h800;
    return value;
  endfunction

  task automatic sweep_words(string phase);
    logic [31:0] rdata;
    for (int a = 0; a < int'(SweepEnd); a += 4) begin
      reg_read(12'(a), rdata);
      reg_write(12'(a), neutral_value(12'(a)));
    end
    for (int a = 0; a < int'(MisalignedEnd); a += 4)
    for (int offset = 1; offset < 4; offset++) begin
      reg_read(12'(a + offset), rdata);
      reg_write(12'(a + offset), 32'hFFFF_FFFF);
    end
    $display("INFO cycle=%0d register sweep %s done", cycle, phase);
  endtask

  // Every lockable field changed and restored, then refused after lock
  task automatic sweep_lockable(bit locked);
    logic [31:0] rdata;
    logic [31:0] held;
    for (int a = int'(RegStagger); a <= int'(RegControl); a += 4) begin
      held = regs.read(12'(a));
      reg_write(12'(a), changed_value(12'(a)));
      reg_read(12'(a), rdata);
      if (!locked) begin
        reg_write(12'(a), held);
        reg_read(12'(a), rdata);
      end
    end
  endtask

  // ==========================================================================
  // Resynchronization status
  // ==========================================================================

  // STATUS is read back to back from the start. The resynchronization bit
  // must be seen with the faulty core excluded and out of the vote mask,
  // and STATUS must then return to three cores voting. Around the release
  // the core may already vote again while the bit is still set, so only the
  // mode, safe, rollback and rejoin fields are held in every read with the
  // bit set.
  task automatic resync_status_sequence();
    logic [31:0] status;
    logic [2:0]  others;
    bit          seen;
    bit          seen_out;
    int unsigned first_seen;
    others = 3'b111 & ~(3'b001 << sweep_core);
    seen = 0;
    seen_out = 0;
    first_seen = 0;
    do begin
      reg_read(RegStatus, status);
      if (status[15]) begin
        if (!seen) first_seen = cycle;
        seen = 1;
        if (status[10:8] == ~others && (status[4:2] & ~others) == 0) seen_out = 1;
        if (status[1:0] != 0 || status[14] || status[16] || status[17])
          fail("STATUS during the resynchronization", "mode 0, no safe, rollback or rejoin bit",
               $sformatf("%h", status));
      end
      if (seen && cycle > first_seen + ResyncStatusLimit) break;
    end while (!(seen && !status[15]) && !stream_done());
    if (!seen) begin
      fail("STATUS resynchronization bit", "seen high after the charge", "never high");
    end else if (!seen_out) begin
      fail("STATUS during the resynchronization", $sformatf(
           "core %0d excluded and out of the vote mask in some read", sweep_core), "never");
    end else begin
      reg_read(RegStatus, status);
      if (status != StatusRunning)
        fail("STATUS after the resynchronization", $sformatf("%h", StatusRunning), $sformatf(
             "%h", status));
      hit("regs.resync_status");
    end
  endtask

  task automatic sweep_sequence();
    logic [31:0] rdata;
    register_busy = 1;
    while (prologue_busy) @(posedge clk);
    if (sweep_kind == "resync") begin
      resync_status_sequence();
      register_busy = 0;
      return;
    end

    // Unlocked
    sweep_words("unlocked");
    sweep_lockable(0);

    // Locked: every lockable register refuses, MODE and LOCK stay writable
    reg_write(RegLock, 32'h1);
    reg_read(RegLock, rdata);
    reg_read(RegStatus, rdata);
    if (!rdata[21]) fail("STATUS lock bit after LOCK", "1", "0");
    sweep_lockable(1);
    sweep_words("locked");
    reg_write(RegLock, 32'h0);
    reg_read(RegLock, rdata);
    reg_write(RegMode, 32'h0);

    // Only a block reset clears the lock
    regs_restart();
    reg_read(RegLock, rdata);
    reg_read(RegStatus, rdata);
    if (rdata[21]) fail("STATUS lock bit after reset", "0", "1");
    reg_write(RegStagger, 32'h2);
    reg_read(RegStagger, rdata);
    hit("regs.sweep");
    register_busy = 0;
  endtask
