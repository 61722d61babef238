// ============================================================================
// opk_input_dist.sv  Per-core delivery of responses and commands
// ============================================================================

module opk_input_dist
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type r_t = logic,
    parameter type b_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCores-1:0][OffsetW-1:0] offset_i,
    input logic [NumCores-1:0]              vote_mask_i,
    input logic [NumCores-1:0]              run_mask_i,

    // ------------------------------------------------------------------------
    // Voted port responses
    // ------------------------------------------------------------------------
    input  logic m_r_valid_i,
    input  r_t   m_r_i,
    output logic m_r_ready_o,

    input  logic m_b_valid_i,
    input  b_t   m_b_i,
    output logic m_b_ready_o,

    // ------------------------------------------------------------------------
    // Core responses
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] core_r_valid_o,
    output r_t   [NumCores-1:0] core_r_o,
    input  logic [NumCores-1:0] core_r_ready_i,

    output logic [NumCores-1:0] core_b_valid_o,
    output b_t   [NumCores-1:0] core_b_o,
    input  logic [NumCores-1:0] core_b_ready_i,

    // ------------------------------------------------------------------------
    // Request readies, interrupts and commands
    // ------------------------------------------------------------------------
    input  logic                lead_aw_ready_i,
    input  logic                lead_w_ready_i,
    input  logic                lead_ar_ready_i,
    output logic [NumCores-1:0] core_aw_ready_o,
    output logic [NumCores-1:0] core_w_ready_o,
    output logic [NumCores-1:0] core_ar_ready_o,

    input  logic [  NumIrq-1:0]             irq_i,
    input  logic                            irq_hold_i,
    output logic [NumCores-1:0][NumIrq-1:0] core_irq_o,

    input  logic [NumCores-1:0] halt_i,
    input  logic [NumCores-1:0] resume_i,
    output logic [NumCores-1:0] core_halt_o,
    output logic [NumCores-1:0] core_resume_o,

    input  logic [NumCores-1:0] cores_run_i,
    output logic [NumCores-1:0] core_rst_no,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] late_r_o,
    output logic [NumCores-1:0] late_b_o,
    output logic                resp_idle_o
);

  localparam int unsigned MaxOffset = 2 * MaxStagger;

  typedef logic [OffsetW-1:0] offset_t;

  // Leading-timeline word carried by the delivery line. Commands carry one bit
  // per core, and each core reads its own bit at its own tap.
  typedef struct packed {
    logic [NumCores-1:0] run;
    logic [NumCores-1:0] resume;
    logic [NumCores-1:0] halt;
    logic [NumIrq-1:0]   irq;
    logic                ar_ready;
    logic                w_ready;
    logic                aw_ready;
    logic                b_arrive;
    logic                r_arrive;
  } deliver_t;

  localparam int unsigned DeliverW = $bits(deliver_t);

  // Raw takes carried by the alignment line
  typedef struct packed {
    logic [NumCores-1:0] b_take;
    logic [NumCores-1:0] r_take;
  } take_t;

  localparam int unsigned TakeW = $bits(take_t);

  // ==========================================================================
  // Offsets
  // ==========================================================================

  offset_t [NumCores-1:0] offset;
  offset_t                offset_max;

  for (genvar c = 0; c < NumCores; c++) begin : g_offset
    assign offset[c] = (offset_i[c] > OffsetW'(MaxOffset)) ? OffsetW'(MaxOffset) : offset_i[c];
  end

  always_comb begin
    offset_max = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (offset[c] > offset_max) begin
        offset_max = offset[c];
      end
    end
  end

  // ==========================================================================
  // Delivery line
  // ==========================================================================

  deliver_t                lead;
  deliver_t [ MaxOffset:0] deliver_tap;
  deliver_t [NumCores-1:0] view;
  logic                    r_arrive;
  logic                    b_arrive;

  // The interrupt hold acts ahead of the line, so every core sees it at its
  // own offset like the request itself
  always_comb begin
    lead          = '0;
    lead.run      = cores_run_i;
    lead.resume   = resume_i;
    lead.halt     = halt_i;
    lead.irq      = irq_hold_i ? '0 : irq_i;
    lead.ar_ready = lead_ar_ready_i;
    lead.w_ready  = lead_w_ready_i;
    lead.aw_ready = lead_aw_ready_i;
    lead.b_arrive = b_arrive;
    lead.r_arrive = r_arrive;
  end

  opk_delay_line #(
      .Width(DeliverW),
      .Depth(MaxOffset)
  ) u_deliver_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (lead),
      .tap_o (deliver_tap)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_view
    assign view[c] = deliver_tap[offset[c]];
  end

  // ==========================================================================
  // Core reset and liveness
  // ==========================================================================

  // Reset release leaves a flop so that the core reset never glitches
  logic [NumCores-1:0] run_q;
  logic [NumCores-1:0] run_change;
  logic [NumCores-1:0] live;
  logic                run_clk;

  // The three flops are too few for a synthesized gate, so an explicit one
  // stops their clock while no core reset changes
  opk_clock_gate u_run_clock_gate (
      .clk_i    (clk_i),
      .en_i     (run_change != '0),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_run
    logic run_d;

    assign run_d         = view[c].run[c] & run_mask_i[c];
    assign run_change[c] = run_d != run_q[c];

    always_ff @(posedge run_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q[c] <= 1'b0;
      end else if (run_d != run_q[c]) begin
        run_q[c] <= run_d;
      end
    end

    assign live[c] = run_q[c] & run_mask_i[c];
  end

  assign core_rst_no = run_q;

  // ==========================================================================
  // Delayed readies, interrupts and commands
  // ==========================================================================

  for (genvar c = 0; c < NumCores; c++) begin : g_deliver
    assign core_aw_ready_o[c] = live[c] & view[c].aw_ready;
    assign core_w_ready_o[c]  = live[c] & view[c].w_ready;
    assign core_ar_ready_o[c] = live[c] & view[c].ar_ready;
    assign core_irq_o[c]      = live[c] ? view[c].irq : '0;
    assign core_halt_o[c]     = live[c] & view[c].halt[c];
    assign core_resume_o[c]   = live[c] & view[c].resume[c];
  end

  // ==========================================================================
  // Alignment line
  // ==========================================================================

  // Each core's takes are delayed by offset_max minus its own offset, which
  // puts every core on the timeline of the latest one
  take_t                take_raw;
  take_t [ MaxOffset:0] take_tap;
  logic  [NumCores-1:0] r_take_aligned;
  logic  [NumCores-1:0] b_take_aligned;

  opk_delay_line #(
      .Width(TakeW),
      .Depth(MaxOffset)
  ) u_align_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (take_raw),
      .tap_o (take_tap)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_align
    offset_t lag;
    take_t   aligned;

    assign lag               = offset_max - offset[c];
    assign aligned           = take_tap[lag];
    assign r_take_aligned[c] = aligned.r_take[c];
    assign b_take_aligned[c] = aligned.b_take[c];
  end

  // ==========================================================================
  // Response buffers
  // ==========================================================================

  logic [NumCores-1:0] r_arrive_core;
  logic [NumCores-1:0] b_arrive_core;
  logic                r_idle;
  logic                b_idle;

  for (genvar c = 0; c < NumCores; c++) begin : g_arrive
    assign r_arrive_core[c] = view[c].r_arrive;
    assign b_arrive_core[c] = view[c].b_arrive;
  end

  opk_resp_buf #(
      .Entries(Cfg.resp_entries),
      .Window (Cfg.window),
      .beat_t (r_t)
  ) u_r_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vote_mask_i   (vote_mask_i),
      .run_mask_i    (run_mask_i),
      .live_i        (live),
      .m_valid_i     (m_r_valid_i),
      .m_beat_i      (m_r_i),
      .m_ready_o     (m_r_ready_o),
      .arrive_o      (r_arrive),
      .arrive_i      (r_arrive_core),
      .core_valid_o  (core_r_valid_o),
      .core_beat_o   (core_r_o),
      .core_ready_i  (core_r_ready_i),
      .take_o        (take_raw.r_take),
      .take_aligned_i(r_take_aligned),
      .late_o        (late_r_o),
      .idle_o        (r_idle)
  );

  opk_resp_buf #(
      .Entries(Cfg.resp_entries),
      .Window (Cfg.window),
      .beat_t (b_t)
  ) u_b_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vote_mask_i   (vote_mask_i),
      .run_mask_i    (run_mask_i),
      .live_i        (live),
      .m_valid_i     (m_b_valid_i),
      .m_beat_i      (m_b_i),
      .m_ready_o     (m_b_ready_o),
      .arrive_o      (b_arrive),
      .arrive_i      (b_arrive_core),
      .core_valid_o  (core_b_valid_o),
      .core_beat_o   (core_b_o),
      .core_ready_i  (core_b_ready_i),
      .take_o        (take_raw.b_take),
      .take_aligned_i(b_take_aligned),
      .late_o        (late_b_o),
      .idle_o        (b_idle)
  );

  assign resp_idle_o = r_idle & b_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert ((2 ** OffsetW) > MaxOffset)
    else $fatal(1, "opk_input_dist: offset field too narrow");
  end

  logic [MaxOffset:0] arrival_in_line;

  for (genvar s = 0; s <= MaxOffset; s++) begin : g_arrival
    assign arrival_in_line[s] = deliver_tap[s].r_arrive | deliver_tap[s].b_arrive;
  end

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offset_i[0] <= OffsetW'(MaxOffset) && offset_i[1] <= OffsetW'(MaxOffset)
      && offset_i[2] <= OffsetW'(MaxOffset));

  // Offsets move only at a release, when nothing is in flight. This holds
  // in reset too, because a held core still counts the strobes at its tap, and
  // a strobe caught between the old and the new tap would be counted twice.
  a_offset_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      offset_i
  ) |-> arrival_in_line == '0 && take_tap[MaxOffset:1] == '0);

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
      !m_r_ready_o && !m_b_ready_o && core_r_valid_o == '0 && core_b_valid_o == '0
      && core_aw_ready_o == '0 && core_w_ready_o == '0 && core_ar_ready_o == '0
      && core_rst_no == '0);

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_core
    a_idle_when_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !run_mask_i[c] |-> !core_r_valid_o[c] && !core_b_valid_o[c] && !core_aw_ready_o[c]
        && !core_w_ready_o[c] && !core_ar_ready_o[c] && core_irq_o[c] == '0
        && !core_halt_o[c] && !core_resume_o[c]);

    a_rst_when_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !run_mask_i[c] |=> !core_rst_no[c]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
