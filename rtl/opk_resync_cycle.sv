// ============================================================================
// opk_resync_cycle.sv  mcycle count enable of the sequence engine
// ============================================================================

module opk_resync_cycle
  import opk_pkg::*;
#(
    parameter int unsigned CountW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             idle_i,
    input logic                             rel_start_i,
    input logic [NumCores-1:0][OffsetW-1:0] offset_i,
    input logic [NumCores-1:0]              wait_set_i,
    input logic [NumCores-1:0]              release_set_i,
    input logic                             stop_step_i,
    input logic                             halt_step_i,
    input logic [  CountW-1:0]              count_i,
    input logic [NumCores-1:0]              run_i,
    input logic [NumCores-1:0]              halt_sent_i,
    input logic [NumCores-1:0]              core_halted_i,

    output logic count_cycle_o
);

  typedef logic [NumCores-1:0] cores_t;

  // ==========================================================================
  // Cycle count
  // ==========================================================================

  // mcycle follows the leading voting core from its release to its halt
  // acknowledge. Up to the halt the count runs on the leading timeline. After
  // it, the count waits until the halt has reached the leading voting core
  // and stops at that core's acknowledge, so the total is that core's own
  // running time even when it lags the leading timeline. A core starts to
  // run one cycle after its run bit or resume reaches it, so the first cycle
  // of a run on the leading timeline is not counted.
  logic                               wait_any;
  logic   [NumCores-1:0][OffsetW-1:0] live_offset_q;
  cores_t                             count_set;
  cores_t                             ack_lead;
  logic   [ OffsetW-1:0]              ack_lead_offset;
  logic                               running_lead;
  logic                               running_lead_q;
  logic                               count_before_halt;
  logic                               count_after_halt;
  logic                               count_cycle_q;
  logic   [NumCores-1:0][OffsetW-1:0] live_offset_d;
  logic                               count_cycle_d;
  logic                               cycle_load;

  assign wait_any      = (wait_set_i != '0);
  assign live_offset_d = rel_start_i ? offset_i : live_offset_q;

  always_comb begin
    ack_lead        = '0;
    ack_lead_offset = '0;
    for (int c = NumCores - 1; c >= 0; c--) begin
      if (wait_set_i[c]) begin
        ack_lead        = cores_t'(1) << c;
        ack_lead_offset = live_offset_q[c];
      end
    end
  end

  // Up to the boundary the awaited cores vote, after it the released ones
  always_comb begin
    if (idle_i) begin
      count_set = '1;
    end else if (wait_any && (stop_step_i || halt_step_i)) begin
      count_set = ack_lead;
    end else begin
      count_set = release_set_i;
    end
  end

  assign running_lead = (run_i & ~halt_sent_i & count_set) != '0;
  assign count_before_halt = running_lead && running_lead_q;
  assign count_after_halt  = halt_step_i && ((ack_lead & halt_sent_i & ~core_halted_i) != '0)
                          && (count_i >= CountW'(ack_lead_offset));

  assign count_cycle_d = count_before_halt || count_after_halt;

  // The offsets and both flags share one enable, high when one of them
  // changes. The flags hold while the cores run without a command.
  assign cycle_load = (live_offset_d != live_offset_q) || (running_lead != running_lead_q)
                   || (count_cycle_d != count_cycle_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_offset_q  <= '0;
      running_lead_q <= 1'b0;
      count_cycle_q  <= 1'b0;
    end else if (cycle_load) begin
      live_offset_q  <= live_offset_d;
      running_lead_q <= running_lead;
      count_cycle_q  <= count_cycle_d;
    end
  end

  assign count_cycle_o = count_cycle_q;

endmodule
