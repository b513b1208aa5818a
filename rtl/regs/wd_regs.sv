// ============================================================================
// wd_regs.sv  Control bits, event counters and bus-error log
// ============================================================================

module wd_regs
  import wd_pkg::*;
  import wd_regs_map_pkg::*;
#(
  parameter bit TRACK_ALL_GPRS = 1'b1,
  parameter bit STACK_CACHE    = 1'b1,
  parameter bit FED            = 1'b1
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  wd_reg_req_t core_regs_req,
  output wd_reg_rsp_t regs_core_rsp,
  input  wd_evt_rvt_t rvt_regs_evt,
  input  wd_evt_eau_t eau_regs_evt,
  input  wd_buserr_t  sq_regs_buserr,
  output wd_ctrl_t    regs_all_ctrl,
  output logic        regs_core_buserr_irq
);

  localparam int unsigned NUM_COUNTERS = 20;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic write_ctrl;
  logic write_status;
  logic cnt_clear;

  assign write_ctrl   = core_regs_req.valid & core_regs_req.write & (core_regs_req.addr == REG_CTRL);
  assign write_status = core_regs_req.valid & core_regs_req.write &
                        (core_regs_req.addr == REG_BUSERR_STATUS);
  assign cnt_clear    = write_ctrl & core_regs_req.wdata[CTRL_CNT_CLEAR_BIT];

  // ==========================================================================
  // Control bits
  // ==========================================================================

  logic early_en_q;
  logic elim_en_q;
  logic buserr_ie_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_en_q  <= 1'b1;
      elim_en_q   <= 1'b1;
      buserr_ie_q <= 1'b1;
    end else if (write_ctrl) begin
      early_en_q  <= core_regs_req.wdata[CTRL_EARLY_EN_BIT];
      elim_en_q   <= core_regs_req.wdata[CTRL_ELIM_EN_BIT];
      buserr_ie_q <= core_regs_req.wdata[CTRL_BUSERR_IE_BIT];
    end
  end

  assign regs_all_ctrl.early_en = early_en_q;
  assign regs_all_ctrl.elim_en  = elim_en_q;

  // ==========================================================================
  // Bus-error log
  // ==========================================================================

  logic   buserr_pending_q;
  paddr_t buserr_addr_q;
  logic   buserr_clear;
  logic   buserr_log;

  assign buserr_clear = write_status & core_regs_req.wdata[BUSERR_STATUS_PENDING_BIT];

  // The first error after a clear is kept; a new error in the clear cycle wins.
  assign buserr_log = sq_regs_buserr.valid & (~buserr_pending_q | buserr_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buserr_pending_q <= 1'b0;
    end else if (sq_regs_buserr.valid | buserr_clear) begin
      buserr_pending_q <= sq_regs_buserr.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buserr_addr_q <= '0;
    end else if (buserr_log) begin
      buserr_addr_q <= sq_regs_buserr.paddr;
    end
  end

  assign regs_core_buserr_irq = buserr_pending_q & buserr_ie_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  evt_cnt_t [NUM_COUNTERS-1:0] counter_inc;
  xlen_t    [NUM_COUNTERS-1:0] counter_q;

  assign counter_inc = {
    eau_regs_evt.drop_disabled,
    eau_regs_evt.drop_holdoff,
    eau_regs_evt.drop_eiq_full,
    eau_regs_evt.drop_overflow,
    eau_regs_evt.drop_overlap,
    eau_regs_evt.drop_unresolved,
    eau_regs_evt.drop_noncache,
    eau_regs_evt.drop_cross,
    eau_regs_evt.drop_fault,
    eau_regs_evt.drop_utlb_miss,
    eau_regs_evt.claim,
    rvt_regs_evt.ld_sp_pending,
    rvt_regs_evt.ld_sp_unknown,
    rvt_regs_evt.ld_sp_early,
    rvt_regs_evt.ld_sp,
    rvt_regs_evt.ld_all_untracked,
    rvt_regs_evt.ld_all_pending,
    rvt_regs_evt.ld_all_unknown,
    rvt_regs_evt.ld_all_early,
    rvt_regs_evt.ld_all
  };

  for (genvar cnt = 0; cnt < NUM_COUNTERS; cnt++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[cnt] <= '0;
      end else if (cnt_clear) begin
        counter_q[cnt] <= '0;
      end else if (counter_inc[cnt] != '0) begin
        counter_q[cnt] <= counter_q[cnt] + XLEN'(counter_inc[cnt]);
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  xlen_t read_data;
  logic  read_fire;

  assign read_fire = core_regs_req.valid & ~core_regs_req.write;

  always_comb begin
    read_data = '0;
    unique case (core_regs_req.addr)
      REG_CTRL: begin
        read_data[CTRL_EARLY_EN_BIT]  = early_en_q;
        read_data[CTRL_ELIM_EN_BIT]   = elim_en_q;
        read_data[CTRL_BUSERR_IE_BIT] = buserr_ie_q;
      end
      REG_CONFIG: begin
        read_data[CONFIG_TRACK_ALL_GPRS_BIT] = TRACK_ALL_GPRS;
        read_data[CONFIG_STACK_CACHE_BIT]    = STACK_CACHE;
        read_data[CONFIG_FED_BIT]            = FED;
      end
      REG_BUSERR_STATUS: read_data[BUSERR_STATUS_PENDING_BIT] = buserr_pending_q;
      REG_BUSERR_ADDR:   read_data[PALEN-1:0] = buserr_addr_q;
      default: begin
        if (core_regs_req.addr >= REG_LD_ALL &&
            core_regs_req.addr <= REG_DROP_DISABLED &&
            core_regs_req.addr[2:0] == 3'd0) begin
          read_data = counter_q[core_regs_req.addr[7:3]-5'(REG_LD_ALL[7:3])];
        end
      end
    endcase
  end

  logic  rsp_valid_q;
  xlen_t rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= read_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      rsp_data_q <= read_data;
    end
  end

  assign regs_core_rsp.valid = rsp_valid_q;
  assign regs_core_rsp.rdata = rsp_data_q;

endmodule
