// ============================================================================
// opk_tb_regs_more.svh  Register map sweep before and after lock
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int unsigned SweepEnd = 4096;
  localparam int unsigned MisalignedEnd = 12'h180;

  string more_kind;

  // ==========================================================================
  // Hooks of the harness
  // ==========================================================================

  function automatic bit more_setup(string test, string words[$]);
    more_kind = "";
    if (test != "regs_sweep") return 0;
    prog = make_random(1500, "", 0);
    more_kind = "sweep";
    return 1;
  endfunction

  function automatic bit more_forks();
    return more_kind != "";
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

  task automatic more_sequence();
    logic [31:0] rdata;
    register_busy = 1;
    while (prologue_busy) @(posedge clk);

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
