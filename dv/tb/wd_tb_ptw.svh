// ============================================================================
// wd_tb_ptw.svh  Page tables and page-walk model
// ============================================================================

class wd_tb_ptw;

  localparam logic [63:0] RAM_VA    = 64'h0000_0000_8000_0000;
  localparam logic [63:0] RAM_SIZE  = 64'h0000_0000_0010_0000;
  localparam logic [63:0] RAM_PA    = 64'h0000_003f_8000_0000;
  localparam logic [63:0] IO_VA     = 64'h0000_0000_9000_0000;
  localparam logic [63:0] IO_SIZE   = 64'h0000_0000_0001_0000;
  localparam logic [63:0] IO_PA     = 64'h0000_0800_0000_0000;
  localparam logic [7:0]  PTE_FLAGS = 8'hc7;

  // Fault window: page k answers as listed in fault_kind
  localparam logic [63:0] FAULT_VA    = 64'h0000_0000_8040_0000;
  localparam int          FAULT_PAGES = 7;
  localparam logic [63:0] FAULT_BACK  = RAM_VA + 64'h000f_0000;

  // Remap window: leaf PTEs are read from memory at REMAP_PTE
  localparam logic [63:0] REMAP_VA    = 64'h0000_0000_8050_0000;
  localparam int          REMAP_PAGES = 2;
  localparam logic [63:0] REMAP_PTE   = RAM_VA + 64'h000e_0000;

  // Last translation the walker gave for each remap page
  static logic [63:0]     remap_pa[REMAP_PAGES];

  wd_tb_l2         l2;

  virtual wd_tb_if vif;
  wd_tb_log        log;

  int              min_latency = 2;
  int              max_latency = 12;
  int              ready_percent = 80;

  bit              busy;
  longint          respond_at;
  logic [35:0]     vpn;
  int              walks;

  function new(virtual wd_tb_if vif, wd_tb_log log);
    this.vif = vif;
    this.log = log;
  endfunction

  // Kinds of the fault window pages
  typedef enum int {
    FK_WALK_PAGE_FAULT,
    FK_NOT_ACCESSED,
    FK_READ_ONLY,
    FK_NOT_DIRTY,
    FK_WIDE_PPN,
    FK_USER_PAGE,
    FK_WALK_ACCESS_FAULT
  } wd_fault_kind_e;

  // Cause expected for an access to fault page k, or -1
  static function int fault_cause(int page, bit is_store);
    case (wd_fault_kind_e'(page))
      FK_WALK_PAGE_FAULT, FK_NOT_ACCESSED, FK_USER_PAGE: return is_store ? 15 : 13;
      FK_READ_ONLY, FK_NOT_DIRTY: return is_store ? 15 : -1;
      default: return is_store ? 7 : 5;
    endcase
  endfunction

  static function logic [63:0] pte_of(logic [63:0] paddr, logic [7:0] flags);
    return {10'h000, paddr[55:12], 2'b00, flags};
  endfunction

  static function bit translate(logic [63:0] vaddr, output logic [63:0] paddr);
    paddr = '0;
    if (vaddr >= FAULT_VA && vaddr < FAULT_VA + 64'(FAULT_PAGES * 4096)) begin
      int page = int'((vaddr - FAULT_VA) >> 12);
      if (fault_cause(page, 0) >= 0) return 0;
      paddr = vaddr - FAULT_VA + FAULT_BACK - RAM_VA + RAM_PA;
      return 1;
    end
    if (vaddr >= REMAP_VA && vaddr < REMAP_VA + 64'(REMAP_PAGES * 4096)) begin
      int page = int'((vaddr - REMAP_VA) >> 12);
      paddr = remap_pa[page] + 64'(vaddr[11:0]);
      return 1;
    end
    if (vaddr >= RAM_VA && vaddr < RAM_VA + RAM_SIZE) begin
      paddr = vaddr - RAM_VA + RAM_PA;
      return 1;
    end
    if (vaddr >= IO_VA && vaddr < IO_VA + IO_SIZE) begin
      paddr = vaddr - IO_VA + IO_PA;
      return 1;
    end
    return 0;
  endfunction

  static function bit cacheable(logic [63:0] paddr);
    return !paddr[wd_pkg::PA_IO_BIT];
  endfunction

  function void reset();
    busy = 0;
  endfunction

  function void drive(longint cycle);
    wd_ptw_rsp_t rsp = '0;
    logic [63:0] paddr;
    vif.ptw_lsu_req_ready = !busy && ($urandom_range(99) < ready_percent);
    if (busy && cycle >= respond_at) begin
      wd_ptw_rsp_t answer;
      if (walk(answer)) begin
        rsp = answer;
        busy = 0;
        walks++;
      end
    end
    vif.ptw_lsu_rsp = rsp;
  endfunction

  // Returns 0 while a remap PTE line must first be taken from the L1
  function bit walk(output wd_ptw_rsp_t rsp);
    logic [63:0] vaddr = 64'({vpn, 12'h000});
    logic [63:0] paddr;
    rsp = '0;
    rsp.valid = 1;
    rsp.level = PG_4K;
    if (vaddr >= FAULT_VA && vaddr < FAULT_VA + 64'(FAULT_PAGES * 4096)) begin
      int page = int'((vaddr - FAULT_VA) >> 12);
      paddr = vaddr - FAULT_VA + FAULT_BACK - RAM_VA + RAM_PA;
      rsp.pte = pte_of(paddr, PTE_FLAGS);
      case (wd_fault_kind_e'(page))
        FK_WALK_PAGE_FAULT:   begin rsp.pte = '0; rsp.page_fault = 1; end
        FK_NOT_ACCESSED:      rsp.pte = pte_of(paddr, PTE_FLAGS & ~8'h40);
        FK_READ_ONLY:         rsp.pte = pte_of(paddr, PTE_FLAGS & ~8'h04);
        FK_NOT_DIRTY:         rsp.pte = pte_of(paddr, PTE_FLAGS & ~8'h80);
        FK_WIDE_PPN:          rsp.pte = pte_of(paddr | 64'h0000_4000_0000_0000, PTE_FLAGS);
        FK_USER_PAGE:         rsp.pte = pte_of(paddr, PTE_FLAGS | 8'h10);
        default:              begin rsp.pte = '0; rsp.access_fault = 1; end
      endcase
      return 1;
    end
    if (vaddr >= REMAP_VA && vaddr < REMAP_VA + 64'(REMAP_PAGES * 4096)) begin
      int          page = int'((vaddr - REMAP_VA) >> 12);
      logic [63:0] pte_pa = REMAP_PTE - RAM_VA + RAM_PA + 64'(8 * page);
      logic [37:0] line = pte_pa[43:6];
      if (l2.grant_open.exists(line) || l2.pending_grant(line)) return 0;
      if (l2.state_of(line) inside {MESI_E, MESI_M}) begin
        if (l2.snoopable(line)) l2.inject_snoop(line, SNP_DOWN);
        return 0;
      end
      foreach (l2.snoop_open[i]) if (l2.snoop_open[i].line == line) return 0;
      rsp.pte = l2.memory.read_word(pte_pa);
      remap_pa[page] = {8'h00, rsp.pte[53:10], 12'h000};
      if ($test$plusargs("verbose"))
        log.info("ptw", $sformatf("remap page %0d PTE %h (L1 state %s)", page, rsp.pte,
                                  l2.state_of(line).name()));
      return 1;
    end
    if (translate(vaddr, paddr)) rsp.pte = pte_of(paddr, PTE_FLAGS);
    else rsp.page_fault = 1;
    return 1;
  endfunction

  function void sample(longint cycle);
    if (vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready) begin
      if (busy) log.error("ptw", "second walk while one is outstanding");
      busy = 1;
      vpn = vif.lsu_ptw_req.vpn;
      if ($test$plusargs("verbose")) log.info("ptw", $sformatf("walk request vpn %h", vpn));
      respond_at = cycle + longint'($urandom_range(max_latency, min_latency));
    end
  endfunction

endclass
