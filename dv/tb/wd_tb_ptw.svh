// ============================================================================
// wd_tb_ptw.svh  Page tables and page-walk model
// ============================================================================

// ============================================================================
// Leaf mappings
// ============================================================================

// One leaf PTE of one address space; flags hold G for a global page
typedef struct {
  logic [63:0]   vaddr;
  wd_pg_e        level;
  logic [63:0]   paddr;
  logic [7:0]    flags;
  int            asid;
  wd_satp_mode_e mode;
} wd_tb_map_t;

class wd_tb_vmap;

  wd_tb_map_t maps[$];

  static function logic [63:0] page_bytes(wd_pg_e level);
    return 64'h1000 << (9 * int'(level));
  endfunction

  // Global pages match every ASID of their mode
  function int find(logic [63:0] vaddr, int asid, wd_satp_mode_e mode);
    foreach (maps[i]) begin
      wd_tb_map_t map = maps[i];
      if (map.mode != mode || !map.flags[5] && map.asid != asid) continue;
      if (vaddr >= map.vaddr && vaddr < map.vaddr + page_bytes(map.level)) return i;
    end
    return -1;
  endfunction

  // Replaces the mapping of the same page and address space, or adds it
  function void set(wd_tb_map_t map);
    foreach (maps[i])
      if (maps[i].vaddr == map.vaddr && maps[i].mode == map.mode &&
          maps[i].asid == map.asid) begin
        maps[i] = map;
        return;
      end
    maps.push_back(map);
  endfunction

  function wd_tb_vmap copy();
    wd_tb_vmap other = new();
    other.maps = maps;
    return other;
  endfunction

endclass

// ============================================================================
// Walker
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

  // Physical keys: a model address with these bits set names PA bits 43:0
  localparam logic [63:0] PHYS_KEY = 64'h4000_0000_0000_0000;

  // Mappings in force, the satp on core_lsu_sys, and changes that the walker
  // takes when the sfence.vma or satp write of a trace index asks to start
  static wd_tb_vmap       live;
  static logic [63:0]     satp;
  static wd_tb_map_t      changes[int][$];

  wd_tb_l2         l2;

  virtual wd_tb_if vif;
  wd_tb_log        log;

  int              min_latency = 2;
  int              max_latency = 12;
  int              ready_percent = 80;

  bit              busy;
  longint          respond_at;
  logic [35:0]     vpn;
  logic [15:0]     asid;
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

  static function void tlbsys_started(int index);
    if (live == null || !changes.exists(index)) return;
    foreach (changes[index][i]) live.set(changes[index][i]);
    changes.delete(index);
  endfunction

  static function wd_satp_mode_e satp_mode(logic [63:0] value);
    return wd_satp_mode_e'(value[63:60]);
  endfunction

  // Sv39 addresses sign-extend bit 38, Sv48 addresses bit 47
  static function bit canonical(logic [63:0] vaddr, wd_satp_mode_e mode);
    if (mode == SATP_SV48) return vaddr[63:47] == '0 || vaddr[63:47] == '1;
    return vaddr[63:38] == '0 || vaddr[63:38] == '1;
  endfunction

  // Translation under the live mappings and the current satp
  static function bit mapped(logic [63:0] vaddr, output logic [63:0] paddr);
    int index;
    paddr = '0;
    if (live == null) return 0;
    index = live.find(vaddr, int'(satp[59:44]), satp_mode(satp));
    if (index < 0) return 0;
    paddr = live.maps[index].paddr + (vaddr - live.maps[index].vaddr);
    return 1;
  endfunction

  static function bit translate(logic [63:0] vaddr, output logic [63:0] paddr);
    paddr = '0;
    if (vaddr[63:60] == PHYS_KEY[63:60]) begin
      paddr = {20'h0, vaddr[43:0]};
      return 1;
    end
    if (mapped(vaddr, paddr)) return 1;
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
    logic [63:0]   vaddr = {{16{vpn[35]}}, vpn, 12'h000};
    logic [63:0]   paddr;
    wd_satp_mode_e mode = satp_mode(vif.core_lsu_sys.satp);
    int            index;
    rsp = '0;
    rsp.valid = 1;
    rsp.level = PG_4K;
    if (!canonical(vaddr, mode)) begin
      rsp.page_fault = 1;
      return 1;
    end
    if (live != null) begin
      index = live.find(vaddr, int'(asid), mode);
      if (index >= 0) begin
        rsp.pte   = pte_of(live.maps[index].paddr, live.maps[index].flags);
        rsp.level = live.maps[index].level;
        return 1;
      end
    end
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
      asid = vif.lsu_ptw_req.asid;
      if ($test$plusargs("verbose")) log.info("ptw", $sformatf("walk request vpn %h", vpn));
      respond_at = cycle + longint'($urandom_range(max_latency, min_latency));
    end
  endfunction

endclass
