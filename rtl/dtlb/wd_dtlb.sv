// ============================================================================
// wd_dtlb.sv  48-entry data TLB with walk port and sfence.vma
// ============================================================================

module wd_dtlb
  import wd_pkg::*;
  import wd_dtlb_pkg::*;
#(
    parameter int unsigned ENTRIES = DTLB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups
    input  wd_dtlb_req_t        [NUM_LD_PIPES-1:0] lq_dtlb_req,
    output wd_dtlb_rsp_t        [NUM_LD_PIPES-1:0] dtlb_lq_rsp,
    input  wd_dtlb_req_t                           sq_dtlb_req,
    output wd_dtlb_rsp_t                           dtlb_sq_rsp,
    input  wd_utlb_refill_req_t                    eau_dtlb_refill_req,
    output wd_utlb_refill_rsp_t                    dtlb_eau_refill_rsp,
    output logic                                   dtlb_all_wake,

    // Micro-TLB maintenance
    output wd_tlb_flush_t                 dtlb_eau_flush,
    output logic          [TLB_GEN_W-1:0] dtlb_eau_gen,

    // System
    input  wd_sys_t    core_dtlb_sys,
    input  wd_sfence_t core_dtlb_sfence,
    output logic       dtlb_core_sfence_done,
    input  logic       sq_dtlb_drained,

    // Page walk
    output wd_ptw_req_t dtlb_ptw_req,
    input  logic        ptw_dtlb_req_ready,
    input  wd_ptw_rsp_t ptw_dtlb_rsp
);

  localparam int unsigned NUM_PORTS = NUM_LD_PIPES + 1;
  localparam int unsigned SQ_PORT = NUM_LD_PIPES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  if (ENTRIES < 2 || ENTRIES > DTLB_ENTRIES) begin : g_size_check
    $error("wd_dtlb: ENTRIES must be from 2 to %0d", DTLB_ENTRIES);
  end

  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_REQ  = 2'd1,
    WALK_WAIT = 2'd2
  } walk_state_e;

  typedef enum logic [1:0] {
    FENCE_IDLE  = 2'd0,
    FENCE_DRAIN = 2'd1,
    FENCE_FLUSH = 2'd2,
    FENCE_DONE  = 2'd3
  } fence_state_e;

  typedef struct packed {
    logic              valid;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic              page_fault;
    logic              access_fault;
  } fault_rec_t;

  // ==========================================================================
  // Translation regime
  // ==========================================================================

  wd_satp_mode_e              satp_mode;
  logic                       translate;
  logic                       sv48;
  logic          [ASID_W-1:0] cur_asid;

  assign satp_mode = wd_satp_mode_e'(core_dtlb_sys.satp[63:60]);
  assign sv48      = (satp_mode == SATP_SV48);
  assign translate = ((satp_mode == SATP_SV39) || sv48) && (core_dtlb_sys.priv != PRIV_M);
  assign cur_asid  = core_dtlb_sys.satp[59:44];

  // ==========================================================================
  // Entry array
  // ==========================================================================

  wd_tlb_entry_t [  ENTRIES-1:0] entry_q;
  logic          [  ENTRIES-1:0] wide_ppn_q;
  logic          [  ENTRIES-1:0] valid_q;
  logic          [  ENTRIES-1:0] valid_d;
  logic                          install;
  wd_tlb_entry_t                 install_entry;
  logic                          install_wide_ppn;
  logic          [  ENTRY_W-1:0] install_idx;
  logic          [  ENTRY_W-1:0] replace_ptr_q;
  logic          [  ENTRIES-1:0] flush_hit;
  logic                          flush_apply;

  // ==========================================================================
  // Lookup ports
  // ==========================================================================

  wd_dtlb_req_t  [NUM_PORTS-1:0] port_req;
  logic          [NUM_PORTS-1:0] port_tlb_hit;
  wd_tlb_entry_t [NUM_PORTS-1:0] port_entry;
  logic          [NUM_PORTS-1:0] port_wide_ppn;
  logic          [NUM_PORTS-1:0] port_miss;
  wd_dtlb_rsp_t  [NUM_PORTS-1:0] port_rsp;
  wd_dtlb_rsp_t  [NUM_PORTS-1:0] port_rsp_q;
  fault_rec_t                    fault_rec_q;

  always_comb begin
    for (int port = 0; port < NUM_LD_PIPES; port++) begin
      port_req[port] = lq_dtlb_req[port];
    end
    port_req[SQ_PORT] = sq_dtlb_req;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic       [  VPN_W-1:0] vpn;
    logic                     canonical;
    logic                     rec_hit;
    logic                     beyond_pa;
    logic       [ENTRIES-1:0] select;
    leaf_perm_t               perm;

    assign perm.r = port_entry[port].r;
    assign perm.w = port_entry[port].w;
    assign perm.x = port_entry[port].x;
    assign perm.u = port_entry[port].u;
    assign perm.a = port_entry[port].a;
    assign perm.d = port_entry[port].d;

    assign vpn = port_req[port].vaddr[12+:VPN_W];
    assign canonical = sv48 ? (&port_req[port].vaddr[63:47] || ~|port_req[port].vaddr[63:47])
                            : (&port_req[port].vaddr[63:38] || ~|port_req[port].vaddr[63:38]);
    assign rec_hit   = fault_rec_q.valid && (fault_rec_q.vpn == vpn)
                     && (fault_rec_q.asid == cur_asid);
    assign beyond_pa = |port_req[port].vaddr[XLEN-1:PALEN];

    wd_dtlb_match #(
        .ENTRIES(ENTRIES)
    ) u_match (
        .entry_i(entry_q),
        .valid_i(valid_q),
        .asid_i (cur_asid),
        .vpn_i  (vpn),
        .hit_o   (port_tlb_hit[port]),
        .select_o(select),
        .entry_o (port_entry[port])
    );

    assign port_wide_ppn[port] = |(select & wide_ppn_q);

    always_comb begin
      port_rsp[port]       = '0;
      port_rsp[port].valid = port_req[port].valid;
      port_miss[port]      = 1'b0;

      // bare mode and M mode
      if (!translate) begin
        port_rsp[port].hit          = 1'b1;
        port_rsp[port].paddr        = port_req[port].vaddr[PALEN-1:0];
        port_rsp[port].access_fault = beyond_pa;

        // non-canonical address
      end else if (!canonical) begin
        port_rsp[port].hit        = 1'b1;
        port_rsp[port].page_fault = 1'b1;

      end else if (port_tlb_hit[port]) begin
        port_rsp[port].hit = 1'b1;
        port_rsp[port].paddr = {
          page_ppn(port_entry[port].ppn, vpn[PPN_W-1:0], port_entry[port].level),
          port_req[port].vaddr[11:0]
        };
        port_rsp[port].page_fault = perm_fault(perm, port_req[port].is_store, core_dtlb_sys.priv,
                                               core_dtlb_sys.sum, core_dtlb_sys.mxr);

        // The leaf checks rank above the access fault of a PPN past PALEN
        port_rsp[port].access_fault = port_wide_ppn[port] && !port_rsp[port].page_fault;

        // faulting walk already done for this page
      end else if (rec_hit) begin
        port_rsp[port].hit          = 1'b1;
        port_rsp[port].page_fault   = fault_rec_q.page_fault;
        port_rsp[port].access_fault = fault_rec_q.access_fault;

      end else begin
        port_miss[port] = port_req[port].valid;
      end

      port_rsp[port].noncache = port_rsp[port].paddr[PA_IO_BIT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rsp_q <= '0;
    end else begin
      port_rsp_q <= port_rsp;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_LD_PIPES; port++) begin
      dtlb_lq_rsp[port] = port_rsp_q[port];
    end
    dtlb_sq_rsp = port_rsp_q[SQ_PORT];
  end

  // ==========================================================================
  // Micro-TLB refill lookup
  // ==========================================================================

  logic                              refill_tlb_hit;
  logic                [ENTRIES-1:0] refill_select;
  wd_tlb_entry_t                     refill_entry;
  wd_utlb_refill_rsp_t               refill_rsp;
  wd_utlb_refill_rsp_t               refill_rsp_q;

  wd_dtlb_match #(
      .ENTRIES(ENTRIES)
  ) u_refill_match (
      .entry_i(entry_q),
      .valid_i(valid_q),
      .asid_i (cur_asid),
      .vpn_i  (eau_dtlb_refill_req.vpn),
      .hit_o   (refill_tlb_hit),
      .select_o(refill_select),
      .entry_o (refill_entry)
  );

  // Without translation an identity 4 KB entry is handed out. Its U bit
  // follows the privilege so that the micro-TLB checks pass. A privilege or
  // satp change flushes the micro-TLB, so such entries never outlive the regime.
  // A page whose PPN lies past PALEN is answered as a miss, because a
  // micro-TLB entry cannot carry its access fault.
  always_comb begin
    refill_rsp       = '0;
    refill_rsp.valid = eau_dtlb_refill_req.valid;
    refill_rsp.gen   = eau_dtlb_refill_req.gen;
    if (!translate) begin
      refill_rsp.hit               = ~|eau_dtlb_refill_req.vpn[VPN_W-1:PPN_W];
      refill_rsp.entry.vpn         = eau_dtlb_refill_req.vpn;
      refill_rsp.entry.ppn         = eau_dtlb_refill_req.vpn[PPN_W-1:0];
      refill_rsp.entry.level       = PG_4K;
      refill_rsp.entry.asid        = cur_asid;
      refill_rsp.entry.global_page = 1'b1;
      refill_rsp.entry.r           = 1'b1;
      refill_rsp.entry.w           = 1'b1;
      refill_rsp.entry.x           = 1'b1;
      refill_rsp.entry.u           = (core_dtlb_sys.priv == PRIV_U);
      refill_rsp.entry.a           = 1'b1;
      refill_rsp.entry.d           = 1'b1;
    end else begin
      refill_rsp.hit   = refill_tlb_hit && !(|(refill_select & wide_ppn_q));
      refill_rsp.entry = refill_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_rsp_q <= '0;
    end else begin
      refill_rsp_q <= refill_rsp;
    end
  end

  assign dtlb_eau_refill_rsp = refill_rsp_q;

  // ==========================================================================
  // Page walker
  // ==========================================================================

  walk_state_e                            walk_state_q;
  logic        [    VPN_W-1:0]            walk_vpn_q;
  logic        [   ASID_W-1:0]            walk_asid_q;
  logic                                   walk_sv48_q;
  logic                                   walk_stale_q;
  logic                                   walk_start;
  logic        [    VPN_W-1:0]            walk_start_vpn;
  logic                                   walk_end;
  logic        [          1:0]            wake_q;
  logic                                   regime_change;
  logic                                   satp_change;

  // Misses are registered before the walk pick. A requester's valid carries
  // its same-cycle kill, which must not reach the pick or the walk VPN, so a
  // killed miss may start a walk a cycle later. Such a walk is harmless. A
  // miss looked up while a walk ends is dropped, because it may be for the
  // page being installed, and its requester retries on the wake.
  logic        [NUM_PORTS-1:0]            miss_q;
  logic        [NUM_PORTS-1:0][VPN_W-1:0] miss_vpn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q <= '0;
    end else begin
      miss_q <= walk_end ? '0 : port_miss;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_miss[port]) begin
        miss_vpn_q[port] <= port_req[port].vaddr[12+:VPN_W];
      end
    end
  end

  // Walk starts rotate over the ports, so that no requester is starved
  logic [NUM_PORTS-1:0] walk_turn_q;
  logic [NUM_PORTS-1:0] walk_pick;

  always_comb begin
    logic found;
    found          = 1'b0;
    walk_pick      = '0;
    walk_start_vpn = miss_vpn_q[0];
    for (int pass = 0; pass < 2; pass++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!found && miss_q[port] && ((pass == 1) || walk_turn_q[port])) begin
          found           = 1'b1;
          walk_pick[port] = 1'b1;
          walk_start_vpn  = miss_vpn_q[port];
        end
      end
    end
    walk_start = found && (walk_state_q == WALK_IDLE);
  end

  // Ports at or above the next turn are tried first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_turn_q <= '1;
    end else if (walk_start) begin
      walk_turn_q <= ~((walk_pick << 1) - 1'b1);
      if (walk_pick[NUM_PORTS-1]) begin
        walk_turn_q <= '1;
      end
    end
  end

  assign walk_end = (walk_state_q == WALK_WAIT) && ptw_dtlb_rsp.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WALK_IDLE;
    end else begin
      case (walk_state_q)
        WALK_IDLE: if (walk_start) walk_state_q <= WALK_REQ;
        WALK_REQ:  if (ptw_dtlb_req_ready) walk_state_q <= WALK_WAIT;
        WALK_WAIT: if (ptw_dtlb_rsp.valid) walk_state_q <= WALK_IDLE;
        default:   walk_state_q <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      walk_vpn_q  <= walk_start_vpn;
      walk_asid_q <= cur_asid;
      walk_sv48_q <= sv48;
    end
  end

  // A walk that overlaps any flush is not installed and leaves no record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_stale_q <= 1'b0;
    end else if (walk_start) begin
      walk_stale_q <= 1'b0;
    end else if (flush_apply || regime_change) begin
      walk_stale_q <= 1'b1;
    end
  end

  // The wake follows the end of the walk by two cycles, so that every miss
  // answered before the install is in the table sees a later wake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      wake_q <= {wake_q[0], walk_end};
    end
  end

  assign dtlb_all_wake = wake_q[1];

  assign dtlb_ptw_req.valid = (walk_state_q == WALK_REQ);
  assign dtlb_ptw_req.vpn = walk_vpn_q;
  assign dtlb_ptw_req.asid = walk_asid_q;

  // ==========================================================================
  // Walk result
  // ==========================================================================

  logic [PTE_PPN_W-1:0] pte_ppn;
  logic [    PPN_W-1:0] low_ppn_mask;
  logic                 pte_page_fault;
  logic                 pte_access_fault;
  logic                 walk_record;

  assign pte_ppn      = ptw_dtlb_rsp.pte[PTE_PPN_LO+:PTE_PPN_W];
  assign low_ppn_mask = ~PPN_W'(vpn_mask(ptw_dtlb_rsp.level));

  // A walk that ended in an access fault returns no PTE, so its contents are
  // not checked and the access fault wins over any page fault. A leaf whose
  // PPN lies past PALEN is installed, and each access checks its permissions
  // before it takes the access fault.
  always_comb begin
    pte_page_fault = ptw_dtlb_rsp.page_fault;
    if (ptw_dtlb_rsp.access_fault) begin
      pte_page_fault = 1'b0;
    end else if (!ptw_dtlb_rsp.pte[PTE_V]
        || (!ptw_dtlb_rsp.pte[PTE_R] && ptw_dtlb_rsp.pte[PTE_W])
        || (!ptw_dtlb_rsp.pte[PTE_R] && !ptw_dtlb_rsp.pte[PTE_X])
        || (|ptw_dtlb_rsp.pte[XLEN-1:PTE_RSVD])
        || (|(pte_ppn[PPN_W-1:0] & low_ppn_mask))
        || (!walk_sv48_q && (ptw_dtlb_rsp.level == PG_512G))) begin
      pte_page_fault = 1'b1;
    end
    pte_access_fault = ptw_dtlb_rsp.access_fault;
  end

  assign install_wide_ppn = |pte_ppn[PTE_PPN_W-1:PPN_W];

  assign install     = walk_end && !walk_stale_q && !flush_apply && !regime_change
                     && !pte_page_fault && !pte_access_fault;
  assign walk_record = walk_end && !walk_stale_q && !flush_apply && !regime_change
                     && (pte_page_fault || pte_access_fault);

  always_comb begin
    install_entry             = '0;
    install_entry.vpn         = walk_vpn_q;
    install_entry.ppn         = pte_ppn[PPN_W-1:0];
    install_entry.level       = ptw_dtlb_rsp.level;
    install_entry.asid        = walk_asid_q;
    install_entry.global_page = ptw_dtlb_rsp.pte[PTE_G];
    install_entry.r           = ptw_dtlb_rsp.pte[PTE_R];
    install_entry.w           = ptw_dtlb_rsp.pte[PTE_W];
    install_entry.x           = ptw_dtlb_rsp.pte[PTE_X];
    install_entry.u           = ptw_dtlb_rsp.pte[PTE_U];
    install_entry.a           = ptw_dtlb_rsp.pte[PTE_A];
    install_entry.d           = ptw_dtlb_rsp.pte[PTE_D];
  end

  // Fault record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_rec_q <= '0;
    end else if (flush_apply || regime_change) begin
      fault_rec_q <= '0;
    end else if (walk_record) begin
      fault_rec_q.valid        <= 1'b1;
      fault_rec_q.vpn          <= walk_vpn_q;
      fault_rec_q.asid         <= walk_asid_q;
      fault_rec_q.page_fault   <= pte_page_fault;
      fault_rec_q.access_fault <= pte_access_fault && !pte_page_fault;
    end
  end

  // ==========================================================================
  // Replacement
  // ==========================================================================

  // First free entry, else round robin
  always_comb begin
    install_idx = replace_ptr_q;
    for (int idx = ENTRIES - 1; idx >= 0; idx--) begin
      if (!valid_q[idx]) begin
        install_idx = ENTRY_W'(idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replace_ptr_q <= '0;
    end else if (install) begin
      replace_ptr_q <= (replace_ptr_q == ENTRY_W'(ENTRIES - 1)) ? '0 : replace_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[install_idx]    <= install_entry;
      wide_ppn_q[install_idx] <= install_wide_ppn;
    end
  end

  // ==========================================================================
  // sfence.vma and satp writes
  // ==========================================================================

  fence_state_e                  fence_state_q;
  wd_tlb_flush_t                 flush;
  wd_tlb_flush_t                 eau_flush_q;
  logic          [    VPN_W-1:0] fence_vpn;
  logic          [TLB_GEN_W-1:0] gen_q;
  wd_priv_e                      priv_q;
  xlen_t                         satp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_state_q <= FENCE_IDLE;
    end else begin
      case (fence_state_q)
        FENCE_IDLE:  if (core_dtlb_sfence.valid) fence_state_q <= FENCE_DRAIN;
        FENCE_DRAIN: if (sq_dtlb_drained) fence_state_q <= FENCE_FLUSH;
        FENCE_FLUSH: fence_state_q <= FENCE_DONE;
        FENCE_DONE:  fence_state_q <= FENCE_IDLE;
        default:     fence_state_q <= FENCE_IDLE;
      endcase
    end
  end

  assign flush_apply           = (fence_state_q == FENCE_FLUSH);
  assign dtlb_core_sfence_done = (fence_state_q == FENCE_DONE);
  assign fence_vpn             = core_dtlb_sfence.vaddr[12+:VPN_W];

  always_comb begin
    flush = '0;
    flush.valid = flush_apply;
    flush.all        = core_dtlb_sfence.satp_write
                     || (!core_dtlb_sfence.addr_valid && !core_dtlb_sfence.asid_valid);
    flush.addr_valid = core_dtlb_sfence.addr_valid && !core_dtlb_sfence.satp_write;
    flush.vpn = fence_vpn;
    flush.asid_valid = core_dtlb_sfence.asid_valid && !core_dtlb_sfence.satp_write;
    flush.asid = core_dtlb_sfence.asid;
  end

  always_comb begin
    for (int idx = 0; idx < ENTRIES; idx++) begin
      flush_hit[idx] = flush.all
        || ((!flush.addr_valid
             || (((entry_q[idx].vpn ^ flush.vpn) & vpn_mask(entry_q[idx].level)) == '0)) &&
          (!flush.asid_valid || (!entry_q[idx].global_page && (entry_q[idx].asid == flush.asid))));
    end
  end

  // A change of privilege or satp also empties the micro-TLB, because its
  // bare-mode entries are only right for the regime that made them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
      satp_q <= '0;
    end else begin
      priv_q <= core_dtlb_sys.priv;
      satp_q <= core_dtlb_sys.satp;
    end
  end

  assign satp_change   = (satp_q != core_dtlb_sys.satp);
  assign regime_change = (priv_q != core_dtlb_sys.priv) || satp_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q       <= '0;
      eau_flush_q <= '0;
    end else begin
      if (flush_apply || regime_change) begin
        gen_q <= gen_q + 1'b1;
      end
      eau_flush_q <= '0;
      if (regime_change) begin
        eau_flush_q.valid <= 1'b1;
        eau_flush_q.all   <= 1'b1;
      end else if (flush_apply) begin
        eau_flush_q <= flush;
      end
    end
  end

  assign dtlb_eau_flush = eau_flush_q;
  assign dtlb_eau_gen   = gen_q;

  // ==========================================================================
  // Valid bits
  // ==========================================================================

  always_comb begin
    valid_d = valid_q;
    if (satp_change) begin
      valid_d = '0;
    end else if (flush_apply) begin
      valid_d = valid_q & ~flush_hit;
    end
    if (install) begin
      valid_d[install_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

endmodule
