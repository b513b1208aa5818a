// ============================================================================
// wd_dc_amo.sv  Atomic engine and LR reservation
// ============================================================================

module wd_dc_amo
  import wd_pkg::*;
  import wd_dc_pkg::*;
  import wd_mhu_pkg::ATOMIC_HOLD;
(
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Store queue
    input  wd_amo_req_t sq_dc_amo_req,
    output logic        dc_sq_amo_ready,
    output wd_amo_rsp_t dc_sq_amo_rsp,
    input  logic        sq_dc_resv_clear,

    // Reservation and LR events, for the miss-handling unit's snoop hold
    output wd_resv_t dc_mhu_resv,

    // Shared pipe
    output sh_op_t         amo_sh_op,
    input  logic           sh_amo_op_ready,
    input  sh_result_t     sh_amo_result,
    output logic           amo_sh_res_valid,
    output line_addr_t     amo_sh_res_line,
    output logic           amo_sh_lost,
    input  wd_line_inval_t sh_amo_snoop_inv,
    input  wd_line_inval_t sh_amo_line_change,
    input  wd_line_inval_t sh_amo_evict,

    // Turn on the shared pipe and hold on fills. The engine does not need
    // the way of an install.
    output logic          amo_sh_due,
    output logic          amo_sh_fill_hold,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_fill_done_t sh_amo_fill_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wd_mesi_e      mhu_amo_fill_state,

    // Invalidations reported by the MHU
    input wd_line_inval_t [NUM_INVAL-1:0] mhu_dc_inval
);

  typedef enum logic [2:0] {
    AMO_IDLE       = 3'd0,
    AMO_LOOK       = 3'd1,
    AMO_LOOK_WAIT  = 3'd2,
    AMO_CALC       = 3'd3,
    AMO_WRITE      = 3'd4,
    AMO_WRITE_WAIT = 3'd5
  } amo_state_e;

  amo_state_e  state_q;
  // The request is held whole and its valid bit is never looked at
  /* verilator lint_off UNUSEDSIGNAL */
  wd_amo_req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  xlen_t       old_q;
  xlen_t       new_q;
  logic        lost_q;
  logic        res_valid_q;
  line_addr_t  res_line_q;
  wd_amo_rsp_t rsp_q;
  line_addr_t  req_line;
  logic        is_word;

  assign req_line = req_q.paddr[PALEN-1:LINE_OFF_W];
  assign is_word  = (req_q.size == SIZE_W);

  // ==========================================================================
  // Operation
  // ==========================================================================

  xlen_t old_value;
  xlen_t amo_result;

  // Old value as returned to the core, 32-bit forms sign-extended
  always_comb begin
    if (is_word) begin
      old_value = req_q.paddr[2] ? {{32{old_q[63]}}, old_q[63:32]} : {{32{old_q[31]}}, old_q[31:0]};
    end else begin
      old_value = old_q;
    end
  end

  always_comb begin
    xlen_t operand;
    xlen_t value;
    logic  less_signed;
    logic  less_unsigned;

    operand = is_word ? {{32{req_q.wdata[31]}}, req_q.wdata[31:0]} : req_q.wdata;
    if (is_word) begin
      less_signed   = $signed(old_value[31:0]) < $signed(operand[31:0]);
      less_unsigned = old_value[31:0] < operand[31:0];
    end else begin
      less_signed   = $signed(old_value) < $signed(operand);
      less_unsigned = old_value < operand;
    end

    case (req_q.amo_op)
      AMO_SWAP: value = operand;
      AMO_ADD:  value = old_value + operand;
      AMO_XOR:  value = old_value ^ operand;
      AMO_AND:  value = old_value & operand;
      AMO_OR:   value = old_value | operand;
      AMO_MIN:  value = less_signed ? old_value : operand;
      AMO_MAX:  value = less_signed ? operand : old_value;
      AMO_MINU: value = less_unsigned ? old_value : operand;
      AMO_MAXU: value = less_unsigned ? operand : old_value;
      default:  value = operand;
    endcase

    amo_result = old_q;
    if (!is_word) begin
      amo_result = value;
    end else if (req_q.paddr[2]) begin
      amo_result[63:32] = value[31:0];
    end else begin
      amo_result[31:0] = value[31:0];
    end
  end

  // ==========================================================================
  // Shared-pipe requests
  // ==========================================================================

  always_comb begin
    amo_sh_op          = '0;
    amo_sh_op.line     = req_line;
    amo_sh_op.dw       = req_q.paddr[5:3];
    amo_sh_op.from_amo = 1'b1;
    case (state_q)
      AMO_LOOK: begin
        amo_sh_op.valid = 1'b1;
        if (req_q.is_sc) begin
          amo_sh_op.kind    = SH_WR;
          amo_sh_op.is_sc   = 1'b1;
          amo_sh_op.byte_en = !is_word ? 8'hff : (req_q.paddr[2] ? 8'hf0 : 8'h0f);
          amo_sh_op.data    = is_word ? {req_q.wdata[31:0], req_q.wdata[31:0]} : req_q.wdata;
        end else begin
          amo_sh_op.kind = SH_RD;
        end
      end
      AMO_WRITE: begin
        amo_sh_op.valid      = 1'b1;
        amo_sh_op.kind       = SH_WR;
        amo_sh_op.byte_en    = 8'hff;
        amo_sh_op.data       = new_q;
        amo_sh_op.check_lost = 1'b1;
      end
      default: amo_sh_op.valid = 1'b0;
    endcase
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic amo_accept;
  logic look_done;

  assign dc_sq_amo_ready = live_i && (state_q == AMO_IDLE);
  assign amo_accept      = sq_dc_amo_req.valid && dc_sq_amo_ready;
  assign look_done       = (state_q == AMO_LOOK_WAIT) && sh_amo_result.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AMO_IDLE;
    end else begin
      case (state_q)
        AMO_IDLE:  if (amo_accept) state_q <= AMO_LOOK;
        AMO_LOOK:  if (sh_amo_op_ready) state_q <= AMO_LOOK_WAIT;
        AMO_LOOK_WAIT: begin
          if (sh_amo_result.valid) begin
            if (sh_amo_result.done && !req_q.is_lr && !req_q.is_sc) begin
              state_q <= AMO_CALC;
            end else begin
              state_q <= AMO_IDLE;
            end
          end
        end
        AMO_CALC:  state_q <= AMO_WRITE;
        AMO_WRITE: if (sh_amo_op_ready) state_q <= AMO_WRITE_WAIT;
        AMO_WRITE_WAIT: begin
          if (sh_amo_result.valid) begin
            state_q <= sh_amo_result.done ? AMO_IDLE : AMO_LOOK;
          end
        end
        default:   state_q <= AMO_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (amo_accept) begin
      req_q <= sq_dc_amo_req;
    end
    if (look_done) begin
      old_q <= sh_amo_result.rdata;
    end
    if (state_q == AMO_CALC) begin
      new_q <= amo_result;
    end
  end

  // The line may be snooped or evicted between the read and the write of an
  // AMO. The write then fails its check and the AMO starts again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if ((state_q == AMO_LOOK) && sh_amo_op_ready) begin
      lost_q <= 1'b0;
    end else if (sh_amo_line_change.valid && (sh_amo_line_change.line == req_line)) begin
      lost_q <= 1'b1;
    end
  end

  assign amo_sh_lost = lost_q;

  // ==========================================================================
  // Turn on the shared pipe
  // ==========================================================================

  // An op refused for a cycle takes the next one ahead of coherence requests.
  // MSHR lookups that read whole lines can otherwise hold the pipe in every
  // cycle and keep an installed atomic past ATOMIC_HOLD.
  logic turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else begin
      turn_q <= amo_sh_op.valid && !sh_amo_op_ready;
    end
  end

  assign amo_sh_due = turn_q && amo_sh_op.valid;

  // ==========================================================================
  // Hold on fills
  // ==========================================================================

  // No fill starts while the engine holds an atomic, nor from the install of
  // the line an atomic missed on until the engine takes that atomic back,
  // because the fill's bank steps give way to coherence lookups and the
  // atomic would wait behind them. The wait for the wake ends after
  // ATOMIC_HOLD cycles, when the install hold is over in any case.
  localparam int unsigned HOLD_W = $clog2(ATOMIC_HOLD);

  logic                   miss_wait_q;
  mshr_idx_t              miss_mshr_q;
  logic                   own_install;
  logic                   install_wait_q;
  logic      [HOLD_W-1:0] install_count_q;

  assign own_install = sh_amo_fill_done.valid && miss_wait_q
                    && (sh_amo_fill_done.mshr == miss_mshr_q)
                    && (mhu_amo_fill_state inside {MESI_M, MESI_E});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_wait_q     <= 1'b0;
      miss_mshr_q     <= '0;
      install_wait_q  <= 1'b0;
      install_count_q <= '0;
    end else begin
      if (sh_amo_result.valid && sh_amo_result.miss_accepted) begin
        miss_wait_q <= 1'b1;
        miss_mshr_q <= sh_amo_result.mshr;
      end else if (amo_accept || own_install) begin
        miss_wait_q <= 1'b0;
      end

      if (own_install) begin
        install_wait_q  <= 1'b1;
        install_count_q <= HOLD_W'(ATOMIC_HOLD - 1);
      end else if (amo_accept || (install_count_q == '0)) begin
        install_wait_q <= 1'b0;
      end else if (install_wait_q) begin
        install_count_q <= install_count_q - 1'b1;
      end
    end
  end

  assign amo_sh_fill_hold = (state_q != AMO_IDLE) || install_wait_q;

  // ==========================================================================
  // Reservation
  // ==========================================================================

  logic       res_set;
  logic       res_clear;
  line_addr_t res_line;

  // Clears in the cycle an LR completes apply to the new line
  assign res_set  = look_done && req_q.is_lr && sh_amo_result.done;
  assign res_line = res_set ? req_line : res_line_q;

  always_comb begin
    res_clear = (sh_amo_snoop_inv.valid && (sh_amo_snoop_inv.line == res_line))
             || (sh_amo_evict.valid && (sh_amo_evict.line == res_line));
    for (int port = 0; port < NUM_INVAL; port++) begin
      if (mhu_dc_inval[port].valid && (mhu_dc_inval[port].line == res_line)) begin
        res_clear = 1'b1;
      end
    end
    if (look_done && req_q.is_sc && sh_amo_result.done) begin
      res_clear = 1'b1;
    end
    if (sq_dc_resv_clear) begin
      res_clear = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (res_set || res_clear) begin
      res_valid_q <= res_set && !res_clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_set) begin
      res_line_q <= req_line;
    end
  end

  assign amo_sh_res_valid = res_valid_q;
  assign amo_sh_res_line  = res_line_q;

  // ==========================================================================
  // Hold events
  // ==========================================================================

  // Registered so that the snoop ready does not depend on the shared pipe
  logic look_start_q;
  logic set_q;
  logic sc_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_start_q <= 1'b0;
      set_q        <= 1'b0;
      sc_start_q   <= 1'b0;
    end else begin
      look_start_q <= amo_accept && sq_dc_amo_req.is_lr;
      set_q        <= res_set && !res_clear;
      sc_start_q   <= amo_accept && sq_dc_amo_req.is_sc && res_valid_q
                   && (sq_dc_amo_req.paddr[PALEN-1:LINE_OFF_W] == res_line_q);
    end
  end

  always_comb begin
    dc_mhu_resv            = '0;
    dc_mhu_resv.look_start = look_start_q;
    dc_mhu_resv.look       = req_q.is_lr && ((state_q == AMO_LOOK) || (state_q == AMO_LOOK_WAIT));
    dc_mhu_resv.look_line  = req_line;
    dc_mhu_resv.set        = set_q;
    dc_mhu_resv.sc_start   = sc_start_q;
    dc_mhu_resv.valid      = res_valid_q;
    dc_mhu_resv.line       = res_line_q;
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (look_done && (!sh_amo_result.done || req_q.is_lr || req_q.is_sc)) begin
        rsp_q.valid         <= 1'b1;
        rsp_q.done          <= sh_amo_result.done;
        rsp_q.miss_accepted <= sh_amo_result.miss_accepted;
        rsp_q.mshr          <= sh_amo_result.mshr;
        rsp_q.sc_fail       <= sh_amo_result.sc_fail;
        if (req_q.is_sc) begin
          rsp_q.rdata <= XLEN'(sh_amo_result.sc_fail);
        end else if (is_word) begin
          rsp_q.rdata <= req_q.paddr[2] ? {{32{sh_amo_result.rdata[63]}}, sh_amo_result.rdata[63:32]}
                                        : {{32{sh_amo_result.rdata[31]}}, sh_amo_result.rdata[31:0]};
        end else begin
          rsp_q.rdata <= sh_amo_result.rdata;
        end
      end
      if ((state_q == AMO_WRITE_WAIT) && sh_amo_result.valid && sh_amo_result.done) begin
        rsp_q.valid <= 1'b1;
        rsp_q.done  <= 1'b1;
        rsp_q.rdata <= old_value;
      end
    end
  end

  assign dc_sq_amo_rsp = rsp_q;

endmodule
