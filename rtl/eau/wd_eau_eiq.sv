// ============================================================================
// wd_eau_eiq.sv  Early-issue queue for claimed loads
// ============================================================================

module wd_eau_eiq
  import wd_pkg::*;
  import wd_eau_pkg::*;
#(
    parameter int unsigned ENTRIES = EIQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Claimed loads without a port, D+4
    input  logic          [DEC_WIDTH-1:0]             eau_eiq_push_d4,
    input  logic                                      eau_eiq_push_en,
    input  logic          [DEC_WIDTH-1:0][RANK_W-1:0] eau_eiq_rank_d4,
    input  wd_eiq_entry_t [DEC_WIDTH-1:0]             eau_eiq_entry_d4,
    output logic          [DEC_WIDTH-1:0]             eiq_eau_room_d4,

    // Stack-cache ports for the next cycle
    input  logic                             eau_eiq_pick_en,
    input  logic          [NUM_SC_PORTS-1:0] lq_eiq_sc_busy,
    output logic          [NUM_SC_PORTS-1:0] eiq_eau_sc_pick,
    output logic          [NUM_SC_PORTS-1:0] eiq_eau_sc_take,
    output wd_eiq_entry_t [NUM_SC_PORTS-1:0] eiq_eau_sc_entry,

    // Data-cache offer
    output wd_early_dc_req_t eau_lq_dc_req,
    input  logic             lq_eau_dc_ready,

    // Kill
    input logic     eau_eiq_recover,
    input logic     eau_eiq_flush,
    input rob_tag_t eau_eiq_kill_tag,
    input rob_tag_t eau_eiq_oldest_tag
);

  typedef logic [ENTRIES-1:0] eiq_mask_t;

  if (ENTRIES < 2 || ENTRIES > EIQ_ENTRIES) begin : g_size_check
    $error("wd_eau_eiq: ENTRIES must be from 2 to %0d", EIQ_ENTRIES);
  end

  function automatic eiq_mask_t lowest_bit(eiq_mask_t mask);
    return mask & (~mask + eiq_mask_t'(1));
  endfunction

  // Oldest member of a set, one-hot
  function automatic eiq_mask_t oldest_of(eiq_mask_t set, eiq_mask_t [ENTRIES-1:0] older);
    eiq_mask_t pick;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic beaten;
      beaten = 1'b0;
      for (int other = 0; other < ENTRIES; other++) begin
        beaten |= set[other] && older[other][entry];
      end
      pick[entry] = set[entry] && !beaten;
    end
    return pick;
  endfunction

  function automatic eiq_mask_t stack_bits(wd_eiq_entry_t [ENTRIES-1:0] data);
    eiq_mask_t bits;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      bits[entry] = data[entry].stack_side;
    end
    return bits;
  endfunction

  function automatic wd_eiq_entry_t entry_mux(eiq_mask_t sel, wd_eiq_entry_t [ENTRIES-1:0] data);
    wd_eiq_entry_t value;
    value = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      value |= sel[entry] ? data[entry] : '0;
    end
    return value;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  eiq_mask_t                     valid_q;
  eiq_mask_t     [  ENTRIES-1:0] older_q;
  wd_eiq_entry_t [  ENTRIES-1:0] entry_q;

  // ==========================================================================
  // Free entries for the next four pushes
  // ==========================================================================

  eiq_mask_t     [DEC_WIDTH-1:0] free_sel;

  always_comb begin
    eiq_mask_t avail;
    avail = ~valid_q;
    for (int rank = 0; rank < DEC_WIDTH; rank++) begin
      free_sel[rank]        = lowest_bit(avail);
      eiq_eau_room_d4[rank] = |avail;
      avail                 = avail & ~free_sel[rank];
    end
  end

  // Entry data and age are written for every push, and the push enable, low
  // in a kill cycle, only gates the valid bit
  eiq_mask_t                           push_mask;
  eiq_mask_t                           push_valid;
  logic      [ENTRIES-1:0][RANK_W-1:0] push_slot;

  always_comb begin
    push_mask = '0;
    push_slot = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (eau_eiq_push_d4[slot] && free_sel[eau_eiq_rank_d4[slot]][entry]) begin
          push_mask[entry] = 1'b1;
          push_slot[entry] = RANK_W'(slot);
        end
      end
    end
  end

  assign push_valid = push_mask & {ENTRIES{eau_eiq_push_en}};

  // ==========================================================================
  // Kill
  // ==========================================================================

  eiq_mask_t squash;

  always_comb begin
    rob_tag_t kill_age;
    kill_age = rob_age(eau_eiq_kill_tag, eau_eiq_oldest_tag);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      squash[entry] = eau_eiq_flush ||
          (eau_eiq_recover && (rob_age(entry_q[entry].rob_tag, eau_eiq_oldest_tag) > kill_age));
    end
  end

  // ==========================================================================
  // Stack-cache pick
  // ==========================================================================

  // The pick runs over the stored entries. The enable, low in a kill cycle,
  // only drops the take, so an entry picked then stays queued.

  eiq_mask_t                    stack_set;
  eiq_mask_t                    stack_first;
  eiq_mask_t                    stack_second;
  logic      [NUM_SC_PORTS-1:0] port_free;
  eiq_mask_t [NUM_SC_PORTS-1:0] port_sel;
  eiq_mask_t                    sc_issue;

  assign stack_set    = valid_q & stack_bits(entry_q);
  assign stack_first  = oldest_of(stack_set, older_q);
  assign stack_second = oldest_of(stack_set & ~stack_first, older_q);
  assign port_free    = ~lq_eiq_sc_busy;

  always_comb begin
    port_sel[0] = port_free[0] ? stack_first : '0;
    port_sel[1] = port_free[1] ? (port_free[0] ? stack_second : stack_first) : '0;
    sc_issue    = '0;
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      eiq_eau_sc_pick[port]  = |port_sel[port];
      eiq_eau_sc_take[port]  = eiq_eau_sc_pick[port] & eau_eiq_pick_en;
      eiq_eau_sc_entry[port] = entry_mux(port_sel[port], entry_q);
      sc_issue               = sc_issue | (port_sel[port] & {ENTRIES{eau_eiq_pick_en}});
    end
  end

  // ==========================================================================
  // Data-cache offer
  // ==========================================================================

  eiq_mask_t dc_first;
  eiq_mask_t dc_issue;

  assign dc_first = oldest_of(valid_q & ~stack_bits(entry_q), older_q);

  always_comb begin
    eau_lq_dc_req       = '0;
    eau_lq_dc_req.valid = (|dc_first) && eau_eiq_pick_en;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (dc_first[entry]) begin
        eau_lq_dc_req.lq_idx = eau_lq_dc_req.lq_idx | entry_q[entry].lq_idx;
        eau_lq_dc_req.paddr  = eau_lq_dc_req.paddr | entry_q[entry].paddr;
      end
    end
  end
  assign dc_issue = (eau_lq_dc_req.valid && lq_eau_dc_ready) ? dc_first : '0;

  // ==========================================================================
  // Update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else begin
      valid_q <= (valid_q & ~sc_issue & ~dc_issue & ~squash) | push_valid;
      for (int row = 0; row < ENTRIES; row++) begin
        for (int col = 0; col < ENTRIES; col++) begin
          if (push_mask[col]) begin
            older_q[row][col] <= !push_mask[row] || (push_slot[row] < push_slot[col]);
          end else if (push_mask[row]) begin
            older_q[row][col] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (push_mask[entry]) begin
        entry_q[entry] <= eau_eiq_entry_d4[push_slot[entry]];
      end
    end
  end

endmodule
