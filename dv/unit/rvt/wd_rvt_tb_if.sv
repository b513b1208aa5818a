// ============================================================================
// wd_rvt_tb_if.sv  Tracker testbench signal bundle
// ============================================================================

interface wd_rvt_tb_if;

  import wd_pkg::*;
  import wd_rvt_pkg::*;

  logic                          clk;
  logic                          rst_n;
  logic                          dec_fire;
  wd_dec_uop_t   [DEC_WIDTH-1:0] dec_uop;
  wd_alloc_t     [DEC_WIDTH-1:0] dec_alloc;
  wd_tails_t     [DEC_WIDTH-1:0] dec_tails;
  wd_learn_t     [NUM_LEARN-1:0] learn;
  wd_commit_t                    commit;
  wd_recover_t                   recover;
  wd_flush_t                     flush;
  wd_ctrl_t                      ctrl;
  wd_kill_t                      kill;
  wd_elim_t      [DEC_WIDTH-1:0] elim;
  wd_t2_mem_t    [DEC_WIDTH-1:0] mem;
  wd_evt_rvt_t                   evt;

  // LVT state, read by the checks
  wd_rvt_entry_t [ NUM_GPRS-1:0] lvt_entry;
  ver_t          [ NUM_GPRS-1:0] lvt_ver;

endinterface
