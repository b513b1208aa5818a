// ============================================================================
// wd_lq_result.sv  Load-queue early results, result kill and ports
// ============================================================================

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
module wd_lq_result
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned ENTRIES     = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input wd_lq_static_t [  ENTRIES-1:0] lq_result_static,
    input wd_lq_ctrl_t   [  ENTRIES-1:0] lq_result_ctrl,
    input wd_lq_data_t   [  ENTRIES-1:0] lq_result_data,
    input logic          [  ENTRIES-1:0] lq_result_kill,
    input lq_ptr_t                       lq_result_head_next,
    input logic          [          2:0] lq_result_commit_count,
    input lq_ptr_t       [NUM_CKPTS-1:0] rvt_result_ckpt_tails_next,
    input wd_recover_t                   core_result_recover,
    input logic                          core_result_flush_valid,

    input  wd_cache_rd_rsp_t [NUM_SC_PORTS-1:0] sc_result_rsp,
    output logic             [NUM_SC_PORTS-1:0] result_lq_early_take,

    input wd_lq_update_t [NUM_LD_PIPES-1:0] pipe_result_update,
    input wd_result_t    [NUM_LD_PIPES-1:0] pipe_result_raw,

    output wd_result_t [NUM_RESULTS-1:0] result_core_result,
    output wd_learn_t  [NUM_RESULTS-1:0] result_rvt_learn
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t entry_of(lq_idx_t idx);
    return idx[ENTRY_W-1:0];
  endfunction

  function automatic lq_ptr_t from_head(entry_t idx, lq_ptr_t head);
    entry_t place;
    place = idx - head[ENTRY_W-1:0];
    return lq_ptr_t'(place);
  endfunction

  // ==========================================================================
  // Early stack-cache responses
  // ==========================================================================

  logic       [NUM_SC_PORTS-1:0] early_take;
  wd_result_t [NUM_SC_PORTS-1:0] early_result_d;
  logic       [NUM_SC_PORTS-1:0] early_result_valid_q;
  wd_result_t [NUM_SC_PORTS-1:0] early_result_q;

  always_comb begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      entry_t                     idx;
      wd_lq_static_t              attrs;
      logic          [2*XLEN-1:0] window;
      xlen_t                      raw;
      idx = entry_of(sc_result_rsp[port].tag.lq_idx);
      attrs = lq_result_static[idx];
      window = sc_result_rsp[port].data >> {lq_result_data[idx].paddr[2:0], 3'b000};
      raw = window[XLEN-1:0];

      // taken even when squashed now, since the kill clears the entry
      early_take[port] = STACK_CACHE && sc_result_rsp[port].valid && sc_result_rsp[port].tag.early
                      && lq_result_ctrl[idx].valid && lq_result_ctrl[idx].state == ST_EARLY;

      early_result_d[port] = '0;
      early_result_d[port].valid = early_take[port] && sc_result_rsp[port].hit;
      early_result_d[port].rob_tag = attrs.rob_tag;
      early_result_d[port].lq_idx = lq_idx_t'(idx);
      early_result_d[port].data = extend_load(raw, attrs.size, attrs.mem_unsigned, attrs.fp);
    end
  end

  assign result_lq_early_take = early_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_result_valid_q <= '0;
    end else begin
      for (int port = 0; port < NUM_SC_PORTS; port++) begin
        early_result_valid_q[port] <= early_result_d[port].valid &&
            !lq_result_kill[entry_of(early_result_d[port].lq_idx)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      if (early_result_d[port].valid) begin
        early_result_q[port] <= early_result_d[port];
      end
    end
  end

  // ==========================================================================
  // Result kill, found a cycle ahead
  // ==========================================================================

  // Each result port keeps one kill bit per checkpoint row, computed against
  // the head and the row tails as they will stand when the result leaves, so
  // a recovery only selects a bit. This keeps the checkpoint read and the
  // pointer compare off the path from the flush port to the result port.
  localparam int unsigned MAX_COMMIT_LOADS = 4;

  lq_idx_t [NUM_RESULTS-1:0]                       result_idx_next;
  lq_ptr_t [  NUM_CKPTS-1:0]                       row_from_next;
  logic    [NUM_RESULTS-1:0][       NUM_CKPTS-1:0] result_row_kill_d;
  logic    [NUM_RESULTS-1:0][       NUM_CKPTS-1:0] result_row_kill_q;
  logic    [NUM_RESULTS-1:0][MAX_COMMIT_LOADS-1:0] result_place_d;
  logic    [NUM_RESULTS-1:0][MAX_COMMIT_LOADS-1:0] result_place_q;

  always_comb begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      result_idx_next[port] = early_result_d[port].lq_idx;
    end
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      result_idx_next[NUM_SC_PORTS+pipe] = pipe_result_update[pipe].lq_idx;
    end

    for (int row = 0; row < NUM_CKPTS; row++) begin
      row_from_next[row] = rvt_result_ckpt_tails_next[row] - lq_result_head_next;
    end

    for (int port = 0; port < NUM_RESULTS; port++) begin
      lq_ptr_t place;
      place = from_head(entry_of(result_idx_next[port]), lq_result_head_next);
      for (int row = 0; row < NUM_CKPTS; row++) begin
        result_row_kill_d[port][row] = place >= row_from_next[row];
      end
      for (int rank = 0; rank < MAX_COMMIT_LOADS; rank++) begin
        result_place_d[port][rank] = place == lq_ptr_t'(rank);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_row_kill_q <= '0;
      result_place_q    <= '0;
    end else begin
      result_row_kill_q <= result_row_kill_d;
      result_place_q    <= result_place_d;
    end
  end

  // recovery select and flush keep
  logic [       NUM_CKPTS-1:0] recover_select;
  logic [MAX_COMMIT_LOADS-1:0] commit_select;
  logic [     NUM_RESULTS-1:0] result_kill;

  always_comb begin
    for (int row = 0; row < NUM_CKPTS; row++) begin
      recover_select[row] = core_result_recover.ckpt_id == ckpt_id_t'(row);
    end
    for (int rank = 0; rank < MAX_COMMIT_LOADS; rank++) begin
      commit_select[rank] = lq_result_commit_count > 3'(rank);
    end

    // A load can complete and commit in one cycle, so a flush keeps the
    // result of a load committed with it.
    for (int port = 0; port < NUM_RESULTS; port++) begin
      if (core_result_flush_valid) begin
        result_kill[port] = !(|(result_place_q[port] & commit_select));
      end else begin
        result_kill[port] = core_result_recover.valid && (|(result_row_kill_q[port] & recover_select));
      end
    end
  end

  // ==========================================================================
  // Result ports
  // ==========================================================================

  wd_result_t [NUM_RESULTS-1:0] result_raw;

  always_comb begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      result_raw[port]       = early_result_q[port];
      result_raw[port].valid = early_result_valid_q[port];
    end
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      result_raw[NUM_SC_PORTS+pipe] = pipe_result_raw[pipe];
    end

    // squashed loads return nothing
    for (int port = 0; port < NUM_RESULTS; port++) begin
      entry_t idx;
      idx = entry_of(result_raw[port].lq_idx);
      result_core_result[port] = result_raw[port];
      result_core_result[port].valid = result_raw[port].valid && !result_kill[port];

      result_rvt_learn[port] = '0;
      result_rvt_learn[port].valid    = result_core_result[port].valid && !result_raw[port].exc
                                     && !lq_result_static[idx].fp && lq_result_static[idx].rd != '0;
      result_rvt_learn[port].rob_tag = result_raw[port].rob_tag;
      result_rvt_learn[port].rd = lq_result_static[idx].rd;
      result_rvt_learn[port].value = result_raw[port].data;
    end
  end

endmodule
