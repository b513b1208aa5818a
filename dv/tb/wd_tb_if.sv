// ============================================================================
// wd_tb_if.sv  Testbench signals of every block port
// ============================================================================

interface wd_tb_if
  import wd_pkg::*;
(
  input logic clk_i
);

  logic rst_ni;

  logic                          core_lsu_dec_valid_d;
  logic                          lsu_core_dec_ready_d;
  wd_dec_uop_t  [DEC_WIDTH-1:0]  core_lsu_dec_uop_d;
  wd_alloc_t    [DEC_WIDTH-1:0]  lsu_core_alloc_d;

  wd_elim_t     [DEC_WIDTH-1:0]  lsu_core_elim_t2;
  wd_claim_t    [DEC_WIDTH-1:0]  lsu_core_claim_d4;

  wd_ld_issue_t [NUM_LD_PIPES-1:0] core_lsu_ld_issue;
  logic         [NUM_LD_PIPES-1:0] lsu_core_ld_issue_ready;
  wd_st_issue_t                  core_lsu_st_issue;
  logic                          lsu_core_st_issue_ready;

  wd_result_t   [NUM_RESULTS-1:0] lsu_core_result;
  wd_st_done_t                   lsu_core_st_done;

  wd_learn_t    [NUM_WB_PORTS-1:0] core_lsu_wb;
  wd_commit_t                    core_lsu_commit;
  wd_recover_t                   core_lsu_recover;
  wd_flush_t                     core_lsu_flush;
  wd_replay_t                    lsu_core_replay;
  wd_start_req_t                 lsu_core_start_req;
  logic                          core_lsu_start_grant;

  wd_sys_t                       core_lsu_sys;
  wd_sfence_t                    core_lsu_sfence;
  logic                          lsu_core_sfence_done;
  wd_reg_req_t                   core_lsu_reg_req;
  wd_reg_rsp_t                   lsu_core_reg_rsp;
  logic                          lsu_core_buserr_irq;

  wd_ptw_req_t                   lsu_ptw_req;
  logic                          ptw_lsu_req_ready;
  wd_ptw_rsp_t                   ptw_lsu_rsp;

  wd_l2_req_t                    lsu_l2_req;
  logic                          l2_lsu_req_ready;
  wd_l2_snp_t                    l2_lsu_snp;
  logic                          lsu_l2_snp_ready;
  wd_l2_srsp_t                   lsu_l2_srsp;
  logic                          l2_lsu_srsp_ready;
  wd_l2_rsp_t                    l2_lsu_rsp;
  logic                          lsu_l2_rsp_ready;
  wd_l2_ack_t                    lsu_l2_ack;
  logic                          l2_lsu_ack_ready;

endinterface
