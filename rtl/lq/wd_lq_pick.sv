// ============================================================================
// wd_lq_pick.sv  Load-queue reissue pick of ready loads
// ============================================================================

module wd_lq_pick
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      lq_pick_active,
    input wd_lq_ctrl_t [ENTRIES-1:0] lq_pick_ctrl,
    // Only the entry bits of the head are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input lq_ptr_t                   lq_pick_head,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    [NUM_LD_PIPES-1:0] pick_lq_valid,
    output lq_idx_t [NUM_LD_PIPES-1:0] pick_lq_idx,
    output logic    [NUM_LD_PIPES-1:0] pick_lq_reissue_valid,
    output lq_idx_t [NUM_LD_PIPES-1:0] pick_lq_reissue_idx
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  // ==========================================================================
  // Ready loads
  // ==========================================================================

  logic    [ENTRIES-1:0] ready_mask;
  logic    [ENTRIES-1:0] at_or_after_head;
  logic    [NUM_LD_PIPES-1:0] pick_valid;
  lq_idx_t [NUM_LD_PIPES-1:0] pick_idx;
  logic    [NUM_LD_PIPES-1:0] reissue_valid_q;
  lq_idx_t [NUM_LD_PIPES-1:0] reissue_idx_q;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ready_mask[entry]       = lq_pick_ctrl[entry].valid && lq_pick_ctrl[entry].state == ST_READY;
      at_or_after_head[entry] = entry_t'(entry) >= lq_pick_head[ENTRY_W-1:0];
    end
  end

  // ==========================================================================
  // Oldest and youngest
  // ==========================================================================

  // Pipe 0 takes the oldest ready load and pipe 1 the youngest, so neither
  // search waits on the other.
  always_comb begin
    logic [ENTRIES-1:0] upper;
    logic [ENTRIES-1:0] lower;
    logic [ENTRIES-1:0] oldest_set;
    logic [ENTRIES-1:0] youngest_set;
    upper        = ready_mask & at_or_after_head;
    lower        = ready_mask & ~at_or_after_head;
    oldest_set   = (|upper) ? upper : lower;
    youngest_set = (|lower) ? lower : upper;
    pick_valid   = '0;
    pick_idx     = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (oldest_set[entry]) begin
        pick_valid[0] = 1'b1;
        pick_idx[0]   = LQ_IDX_W'(entry);
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (youngest_set[entry]) begin
        pick_valid[1] = 1'b1;
        pick_idx[1]   = LQ_IDX_W'(entry);
      end
    end
    if (pick_idx[1] == pick_idx[0]) begin
      pick_valid[1] = 1'b0;
    end
    pick_valid &= {NUM_LD_PIPES{lq_pick_active}};
  end

  // ==========================================================================
  // Reissue registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reissue_valid_q <= '0;
    end else begin
      reissue_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (pick_valid[pipe]) begin
        reissue_idx_q[pipe] <= pick_idx[pipe];
      end
    end
  end

  assign pick_lq_valid         = pick_valid;
  assign pick_lq_idx           = pick_idx;
  assign pick_lq_reissue_valid = reissue_valid_q;
  assign pick_lq_reissue_idx   = reissue_idx_q;

endmodule
