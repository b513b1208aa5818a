// ============================================================================
// wd_pkg.sv  Shared widths, enumerations and interface structs
// ============================================================================

package wd_pkg;

  // Shared by every unit, and no single unit uses every constant
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned XLEN            = 64;
  localparam int unsigned PALEN           = 44;
  localparam int unsigned VPN_W           = 36;
  localparam int unsigned PPN_W           = PALEN - 12;
  localparam int unsigned ASID_W          = 16;
  localparam int unsigned ROB_TAG_W       = 8;
  localparam int unsigned IMM_W           = 32;
  localparam int unsigned PREFIX_W        = 14;

  localparam int unsigned DEC_WIDTH       = 4;
  localparam int unsigned NUM_GPRS        = 32;
  localparam int unsigned GPR_W           = 5;

  localparam int unsigned LQ_ENTRIES      = 64;
  localparam int unsigned LQ_IDX_W        = 6;
  localparam int unsigned SQ_ENTRIES      = 48;
  localparam int unsigned SQ_IDX_W        = 6;
  localparam int unsigned NUM_CKPTS       = 24;
  localparam int unsigned CKPT_W          = 5;
  localparam int unsigned EIQ_ENTRIES     = 16;
  localparam int unsigned FED_ENTRIES     = 32;
  localparam int unsigned FED_IDX_W       = 5;
  localparam int unsigned CB_ENTRIES      = 8;
  localparam int unsigned MSHR_ENTRIES    = 16;
  localparam int unsigned MSHR_W          = 4;
  localparam int unsigned L2_ID_W         = 5;
  localparam int unsigned UTLB_ENTRIES    = 8;
  localparam int unsigned DTLB_ENTRIES    = 48;
  localparam int unsigned TLB_GEN_W       = 4;

  localparam int unsigned LINE_BYTES      = 64;
  localparam int unsigned LINE_OFF_W      = 6;
  localparam int unsigned LINE_ADDR_W     = PALEN - LINE_OFF_W;
  localparam int unsigned LINE_W          = LINE_BYTES * 8;
  localparam int unsigned L2_DATA_W       = 256;
  localparam int unsigned L2_BEATS        = LINE_W / L2_DATA_W;

  localparam int unsigned SC_SETS         = 32;
  localparam int unsigned SC_WAYS         = 4;
  localparam int unsigned DC_SETS         = 64;
  localparam int unsigned DC_WAYS         = 8;
  localparam int unsigned DC_BANKS        = 4;
  localparam int unsigned CACHE_SET_W     = $clog2(DC_SETS);
  localparam int unsigned CACHE_WAY_W     = $clog2(DC_WAYS);

  localparam int unsigned NUM_LD_PIPES    = 2;
  localparam int unsigned NUM_SC_PORTS    = 2;
  localparam int unsigned NUM_RESULTS     = 4;
  localparam int unsigned NUM_WB_PORTS    = 4;
  localparam int unsigned NUM_LEARN       = NUM_WB_PORTS + NUM_RESULTS + 1;
  localparam int unsigned NUM_MISS_PORTS  = 6;
  localparam int unsigned NUM_INVAL       = 2;

  localparam int unsigned REG_ADDR_W      = 8;
  localparam int unsigned CNT_W           = 3;

  // Tracked bases, in checkpoint order
  localparam int unsigned NUM_BASES       = 4;
  localparam logic [GPR_W-1:0] REG_SP     = 5'd2;
  localparam logic [GPR_W-1:0] REG_GP     = 5'd3;
  localparam logic [GPR_W-1:0] REG_TP     = 5'd4;
  localparam logic [GPR_W-1:0] REG_S0     = 5'd8;

  // Physical addresses with this bit set are device memory
  localparam int unsigned PA_IO_BIT       = PALEN - 1;

  typedef logic [XLEN-1:0]        xlen_t;
  typedef logic [PALEN-1:0]       paddr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [ROB_TAG_W-1:0]   rob_tag_t;
  typedef logic [GPR_W-1:0]       gpr_t;
  typedef logic [LQ_IDX_W-1:0]    lq_idx_t;
  typedef logic [SQ_IDX_W-1:0]    sq_idx_t;
  typedef logic [LQ_IDX_W:0]      lq_ptr_t;
  typedef logic [SQ_IDX_W:0]      sq_ptr_t;
  typedef logic [FED_IDX_W:0]     fed_ptr_t;
  typedef logic [CKPT_W-1:0]      ckpt_id_t;
  typedef logic [MSHR_W-1:0]      mshr_idx_t;
  typedef logic [LINE_W-1:0]      line_data_t;
  typedef logic [CNT_W-1:0]       evt_cnt_t;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [4:0] {
    OP_NONE   = 5'd0,
    OP_ADDI   = 5'd1,
    OP_LUI    = 5'd2,
    OP_AUIPC  = 5'd3,
    OP_ADD    = 5'd4,
    OP_SUB    = 5'd5,
    OP_OR     = 5'd6,
    OP_XOR    = 5'd7,
    OP_AND    = 5'd8,
    OP_OTHER  = 5'd9,
    OP_LOAD   = 5'd10,
    OP_STORE  = 5'd11,
    OP_AMO    = 5'd12,
    OP_LR     = 5'd13,
    OP_SC     = 5'd14,
    OP_FENCE  = 5'd15,
    OP_TLBSYS = 5'd16
  } wd_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } wd_size_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } wd_amo_e;

  typedef enum logic [1:0] {
    RS_UNKNOWN = 2'd0,
    RS_PENDING = 2'd1,
    RS_KNOWN   = 2'd2
  } wd_rstate_e;

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } wd_mesi_e;

  // RISC-V exception codes returned on the result ports
  typedef enum logic [3:0] {
    EXC_LD_MISALIGNED = 4'd4,
    EXC_LD_ACCESS     = 4'd5,
    EXC_ST_MISALIGNED = 4'd6,
    EXC_ST_ACCESS     = 4'd7,
    EXC_LD_PAGE       = 4'd13,
    EXC_ST_PAGE       = 4'd15
  } wd_exc_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } wd_priv_e;

  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } wd_satp_mode_e;

  // Page size as the level of the leaf PTE
  typedef enum logic [1:0] {
    PG_4K   = 2'd0,
    PG_2M   = 2'd1,
    PG_1G   = 2'd2,
    PG_512G = 2'd3
  } wd_pg_e;

  // Why a load's address was not formed at T2
  typedef enum logic [2:0] {
    RES_EARLY     = 3'd0,
    RES_UNKNOWN   = 3'd1,
    RES_PENDING   = 3'd2,
    RES_UNTRACKED = 3'd3,
    RES_INELIGIBLE = 3'd4
  } wd_res_e;

  // Why a resolved load was not claimed at D+4
  typedef enum logic [3:0] {
    CLM_CLAIMED    = 4'd0,
    CLM_UTLB_MISS  = 4'd1,
    CLM_FAULT      = 4'd2,
    CLM_CROSS      = 4'd3,
    CLM_NONCACHE   = 4'd4,
    CLM_UNRESOLVED = 4'd5,
    CLM_OVERLAP    = 4'd6,
    CLM_OVERFLOW   = 4'd7,
    CLM_EIQ_FULL   = 4'd8,
    CLM_HOLDOFF    = 4'd9,
    CLM_DISABLED   = 4'd10
  } wd_claim_e;

  // ==========================================================================
  // Core ports
  // ==========================================================================

  typedef struct packed {
    logic     valid;
    wd_op_e   op;
    logic     branch;
    ckpt_id_t ckpt_id;
    gpr_t     rd;
    gpr_t     rs1;
    gpr_t     rs2;
    logic [IMM_W-1:0] imm;
    xlen_t    pc;
    rob_tag_t rob_tag;
    wd_size_e size;
    logic     mem_unsigned;
    logic     fp;
    wd_amo_e  amo_op;
    logic     aq;
    logic     rl;
  } wd_dec_uop_t;

  typedef struct packed {
    logic    ld_valid;
    lq_idx_t lq_idx;
    logic    st_valid;
    sq_idx_t sq_idx;
  } wd_alloc_t;

  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
    gpr_t     rd;
    xlen_t    value;
  } wd_elim_t;

  typedef struct packed {
    logic     valid;
    logic     claimed;
    lq_idx_t  lq_idx;
    rob_tag_t rob_tag;
  } wd_claim_t;

  typedef struct packed {
    logic     valid;
    lq_idx_t  lq_idx;
    xlen_t    base;
    logic [IMM_W-1:0] imm;
  } wd_ld_issue_t;

  typedef struct packed {
    logic     valid;
    sq_idx_t  sq_idx;
    xlen_t    base;
    logic [IMM_W-1:0] imm;
    xlen_t    data;
  } wd_st_issue_t;

  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
    lq_idx_t  lq_idx;
    xlen_t    data;
    logic     exc;
    wd_exc_e  cause;
    xlen_t    tval;
  } wd_result_t;

  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
    sq_idx_t  sq_idx;
    logic     has_data;
    xlen_t    data;
    logic     exc;
    wd_exc_e  cause;
    xlen_t    tval;
  } wd_st_done_t;

  // Integer writeback and internal learn ports share one shape
  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
    gpr_t     rd;
    xlen_t    value;
  } wd_learn_t;

  typedef struct packed {
    logic [2:0] ld_count;
    logic [2:0] st_count;
    logic       oldest_valid;
    rob_tag_t   oldest_tag;
  } wd_commit_t;

  typedef struct packed {
    logic     valid;
    ckpt_id_t ckpt_id;
    rob_tag_t rob_tag;
  } wd_recover_t;

  typedef struct packed {
    logic  valid;
    xlen_t sp;
    xlen_t s0;
    xlen_t gp;
    xlen_t tp;
  } wd_flush_t;

  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
  } wd_replay_t;

  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
  } wd_start_req_t;

  typedef struct packed {
    wd_priv_e priv;
    xlen_t    satp;
    logic     sum;
    logic     mxr;
  } wd_sys_t;

  // sfence.vma or satp write, held until done
  typedef struct packed {
    logic              valid;
    logic              satp_write;
    logic              addr_valid;
    xlen_t             vaddr;
    logic              asid_valid;
    logic [ASID_W-1:0] asid;
  } wd_sfence_t;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    xlen_t                 wdata;
  } wd_reg_req_t;

  typedef struct packed {
    logic  valid;
    xlen_t rdata;
  } wd_reg_rsp_t;

  // ==========================================================================
  // Page walk port
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
  } wd_ptw_req_t;

  typedef struct packed {
    logic  valid;
    xlen_t pte;
    wd_pg_e level;
    logic  page_fault;
    logic  access_fault;
  } wd_ptw_rsp_t;

  // ==========================================================================
  // L2 channels
  // ==========================================================================

  typedef enum logic [1:0] {
    L2_GETS  = 2'd0,
    L2_GETM  = 2'd1,
    L2_NC_RD = 2'd2,
    L2_NC_WR = 2'd3
  } wd_l2_req_op_e;

  typedef enum logic [0:0] {
    SNP_INV  = 1'b0,
    SNP_DOWN = 1'b1
  } wd_l2_snp_op_e;

  typedef enum logic [1:0] {
    SRSP_ACK      = 2'd0,
    SRSP_ACK_DATA = 2'd1,
    SRSP_PUTM     = 2'd2,
    SRSP_EVICT    = 2'd3
  } wd_l2_srsp_op_e;

  typedef enum logic [2:0] {
    RSP_GRANT_S   = 3'd0,
    RSP_GRANT_E   = 3'd1,
    RSP_GRANT_M   = 3'd2,
    RSP_EVICT_ACK = 3'd3,
    RSP_NC_DATA   = 3'd4,
    RSP_NC_ACK    = 3'd5
  } wd_l2_rsp_op_e;

  typedef struct packed {
    logic               valid;
    wd_l2_req_op_e      op;
    logic               shared_hint;
    paddr_t             addr;
    logic [L2_ID_W-1:0] id;
    wd_size_e           size;
    xlen_t              wdata;
  } wd_l2_req_t;

  typedef struct packed {
    logic          valid;
    wd_l2_snp_op_e op;
    line_addr_t    line;
  } wd_l2_snp_t;

  typedef struct packed {
    logic                 valid;
    wd_l2_srsp_op_e       op;
    line_addr_t           line;
    logic [L2_ID_W-1:0]   id;
    logic                 beat;
    logic                 last;
    logic [L2_DATA_W-1:0] data;
  } wd_l2_srsp_t;

  typedef struct packed {
    logic                 valid;
    wd_l2_rsp_op_e        op;
    logic [L2_ID_W-1:0]   id;
    logic                 beat;
    logic                 last;
    logic                 error;
    logic [L2_DATA_W-1:0] data;
  } wd_l2_rsp_t;

  typedef struct packed {
    logic               valid;
    logic [L2_ID_W-1:0] id;
  } wd_l2_ack_t;

  // ==========================================================================
  // Front end to early address unit
  // ==========================================================================

  // Restored or recorded queue tails
  typedef struct packed {
    lq_ptr_t  lq;
    sq_ptr_t  sq;
    fed_ptr_t fed;
  } wd_tails_t;

  // One memory uop leaving T2
  typedef struct packed {
    logic     valid;
    logic     is_load;
    logic     is_store;
    logic     addr_known;
    wd_res_e  res_cause;
    xlen_t    vaddr;
    gpr_t     base;
    logic     stack_base;
    wd_size_e size;
    logic     mem_unsigned;
    logic     fp;
    gpr_t     rd;
    rob_tag_t rob_tag;
    lq_idx_t  lq_idx;
    sq_idx_t  sq_idx;
    fed_ptr_t fed_ptr;
  } wd_t2_mem_t;

  // Broadcast kill of younger work
  typedef struct packed {
    logic      recover;
    logic      flush;
    rob_tag_t  rob_tag;
    wd_tails_t tails;
  } wd_kill_t;

  // ==========================================================================
  // Translation
  // ==========================================================================

  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic [PPN_W-1:0]  ppn;
    wd_pg_e            level;
    logic [ASID_W-1:0] asid;
    logic              global_page;
    logic              r;
    logic              w;
    logic              x;
    logic              u;
    logic              a;
    logic              d;
  } wd_tlb_entry_t;

  typedef struct packed {
    logic  valid;
    xlen_t vaddr;
    logic  is_store;
  } wd_dtlb_req_t;

  // Registered, one cycle after the request
  typedef struct packed {
    logic   valid;
    logic   hit;
    paddr_t paddr;
    logic   page_fault;
    logic   access_fault;
    logic   noncache;
  } wd_dtlb_rsp_t;

  typedef struct packed {
    logic                 valid;
    logic [VPN_W-1:0]     vpn;
    logic [TLB_GEN_W-1:0] gen;
  } wd_utlb_refill_req_t;

  typedef struct packed {
    logic                 valid;
    logic                 hit;
    wd_tlb_entry_t        entry;
    logic [TLB_GEN_W-1:0] gen;
  } wd_utlb_refill_rsp_t;

  typedef struct packed {
    logic              valid;
    logic              all;
    logic              addr_valid;
    logic [VPN_W-1:0]  vpn;
    logic              asid_valid;
    logic [ASID_W-1:0] asid;
  } wd_tlb_flush_t;

  // ==========================================================================
  // Load paths
  // ==========================================================================

  typedef struct packed {
    lq_idx_t lq_idx;
    logic    early;
  } wd_ld_tag_t;

  // Claimed early load, D+4
  typedef struct packed {
    logic     valid;
    lq_idx_t  lq_idx;
    paddr_t   paddr;
    xlen_t    vaddr;
    logic     stack_base;
  } wd_claim_ld_t;

  // Early data-cache load from the EIQ into a free back-end pipe
  typedef struct packed {
    logic    valid;
    lq_idx_t lq_idx;
    paddr_t  paddr;
  } wd_early_dc_req_t;

  // Cache read request with physical address (stack cache at X, data cache at E3)
  typedef struct packed {
    logic       valid;
    paddr_t     paddr;
    wd_size_e   size;
    wd_ld_tag_t tag;
  } wd_cache_rd_req_t;

  // Data-cache tag and bank read, E2
  typedef struct packed {
    logic     valid;
    logic [11:0] vaddr_low;
    wd_size_e size;
  } wd_dc_rd_index_t;

  // Two adjacent doublewords of the line from the addressed one
  typedef struct packed {
    logic       valid;
    logic       hit;
    logic       conflict;
    logic       miss_accepted;
    mshr_idx_t  mshr;
    logic [2*XLEN-1:0] data;
    wd_ld_tag_t tag;
  } wd_cache_rd_rsp_t;

  // Store-to-load forwarding search, E3 request and E4 answer
  typedef struct packed {
    logic     valid;
    paddr_t   paddr;
    wd_size_e size;
    sq_ptr_t  sq_tail;
  } wd_fwd_req_t;

  typedef struct packed {
    logic              valid;
    logic [15:0]       byte_valid;
    logic [2*XLEN-1:0] data;
    logic              wait_data;
    sq_idx_t           wait_sq_idx;
  } wd_fwd_rsp_t;

  // Store address resolved in the back-end store pipe. order_valid is the
  // same pulse without this cycle's kill and is read only by the load queue's
  // replay marks, which drop a squashed load on their own.
  typedef struct packed {
    logic     valid;
    logic     order_valid;
    sq_idx_t  sq_idx;
    sq_ptr_t  sq_ptr;
    paddr_t   paddr;
    logic [3:0] bytes;
  } wd_st_resolve_t;

  typedef struct packed {
    logic    valid;
    sq_idx_t sq_idx;
  } wd_st_data_t;

  // Commit-buffer overlap probe of one claimable load, D+4
  typedef struct packed {
    logic     valid;
    paddr_t   paddr;
    wd_size_e size;
  } wd_cb_probe_t;

  // ==========================================================================
  // Commit buffer drain and atomics
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    paddr_t     paddr;
    logic [7:0] byte_en;
    xlen_t      data;
  } wd_cache_wr_req_t;

  typedef struct packed {
    logic      valid;
    logic      done;
    logic      miss_accepted;
    mshr_idx_t mshr;
  } wd_cache_wr_rsp_t;

  typedef struct packed {
    logic     valid;
    paddr_t   paddr;
    wd_size_e size;
    wd_amo_e  amo_op;
    logic     is_lr;
    logic     is_sc;
    xlen_t    wdata;
  } wd_amo_req_t;

  typedef struct packed {
    logic      valid;
    logic      done;
    logic      miss_accepted;
    mshr_idx_t mshr;
    logic      sc_fail;
    xlen_t     rdata;
  } wd_amo_rsp_t;

  typedef struct packed {
    logic   valid;
    paddr_t paddr;
  } wd_buserr_t;

  // ==========================================================================
  // Miss handling and coherence
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       want_m;
    logic       to_stack;
  } wd_miss_req_t;

  typedef struct packed {
    logic      accepted;
    mshr_idx_t mshr;
  } wd_miss_rsp_t;

  // MSHR finished: line installed, or the fill failed
  typedef struct packed {
    logic      valid;
    mshr_idx_t mshr;
    logic      error;
  } wd_mshr_wake_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } wd_line_inval_t;

  // LR reservation and atomic-engine events, for the snoop hold. The pulses
  // name events of the previous cycle.
  typedef struct packed {
    logic       look_start;
    logic       look;
    line_addr_t look_line;
    logic       set;
    logic       sc_start;
    logic       valid;
    line_addr_t line;
  } wd_resv_t;

  typedef struct packed {
    logic   valid;
    logic   from_lq;
    paddr_t paddr;
    logic   write;
    wd_size_e size;
    xlen_t  wdata;
  } wd_nc_req_t;

  typedef struct packed {
    logic  valid;
    logic  to_lq;
    logic  error;
    xlen_t rdata;
  } wd_nc_rsp_t;

  // Lookup, read, invalidate or downgrade of one line in one cache
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       snoop;
    logic       read;
    logic       inv;
    logic       down;
  } wd_coh_req_t;

  typedef struct packed {
    logic       valid;
    logic       hit;
    wd_mesi_e   state;
    line_data_t data;
  } wd_coh_rsp_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    wd_mesi_e   state;
    line_data_t data;
    mshr_idx_t  mshr;
  } wd_fill_req_t;

  // The way is that of the installed line, in the cache's own encoding
  typedef struct packed {
    logic                   valid;
    mshr_idx_t              mshr;
    logic [CACHE_WAY_W-1:0] way;
  } wd_fill_done_t;

  // Set and way of a line held for a load, one record for each MSHR. The set
  // is the low line address bits, and a cache with fewer sets uses fewer.
  typedef struct packed {
    logic                   valid;
    logic [CACHE_SET_W-1:0] set;
    logic [CACHE_WAY_W-1:0] way;
  } wd_way_hold_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    wd_mesi_e   state;
    line_data_t data;
  } wd_victim_t;

  // ==========================================================================
  // Registers and events
  // ==========================================================================

  typedef struct packed {
    logic early_en;
    logic elim_en;
  } wd_ctrl_t;

  typedef struct packed {
    evt_cnt_t ld_all;
    evt_cnt_t ld_all_early;
    evt_cnt_t ld_all_unknown;
    evt_cnt_t ld_all_pending;
    evt_cnt_t ld_all_untracked;
    evt_cnt_t ld_sp;
    evt_cnt_t ld_sp_early;
    evt_cnt_t ld_sp_unknown;
    evt_cnt_t ld_sp_pending;
  } wd_evt_rvt_t;

  typedef struct packed {
    evt_cnt_t claim;
    evt_cnt_t drop_utlb_miss;
    evt_cnt_t drop_fault;
    evt_cnt_t drop_cross;
    evt_cnt_t drop_noncache;
    evt_cnt_t drop_unresolved;
    evt_cnt_t drop_overlap;
    evt_cnt_t drop_overflow;
    evt_cnt_t drop_eiq_full;
    evt_cnt_t drop_holdoff;
    evt_cnt_t drop_disabled;
  } wd_evt_eau_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
