// ============================================================================
// wd_tb_translation.svh  Translation, forwarding and atomic tests
// ============================================================================

class wd_tb_translation extends wd_tb_coherence;

  localparam logic [63:0] FWD_AREA   = wd_tb_ptw::RAM_VA + 64'h0004_0000;
  localparam logic [63:0] CONST_AREA = wd_tb_ptw::RAM_VA + 64'h0005_8000;

  // PTE flags
  localparam logic [7:0] PTE_V    = 8'h01;
  localparam logic [7:0] PTE_R    = 8'h02;
  localparam logic [7:0] PTE_W    = 8'h04;
  localparam logic [7:0] PTE_X    = 8'h08;
  localparam logic [7:0] PTE_U    = 8'h10;
  localparam logic [7:0] PTE_G    = 8'h20;
  localparam logic [7:0] PTE_A    = 8'h40;
  localparam logic [7:0] PTE_D    = 8'h80;
  localparam logic [7:0] PTE_RWAD = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D;

  // Status word of a csrw.status record: privilege, SUM, MXR
  localparam logic [63:0] STATUS_S     = 64'h1;
  localparam logic [63:0] STATUS_U     = 64'h0;
  localparam logic [63:0] STATUS_SUM   = 64'h4;
  localparam logic [63:0] STATUS_MXR   = 64'h8;

  typedef struct {
    int size;
    int offset;
  } wd_tb_place_t;

  int          const_slots;
  bit          seeded[logic [63:0]];

  // Non-cacheable write acknowledgements, counted from 1, that carry an error
  bit          nc_ack_error[int];
  int          nc_acks;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "forward_window":    test_forward_window();
      "tlb_regimes":       test_tlb_regimes();
      "sfence_forms":      test_sfence_forms();
      "page_fault_kinds":  test_page_fault_kinds();
      "amo_misaligned":    test_amo_misaligned();
      "nc_errors":         test_nc_errors();
      "replay_stale_base": test_replay_stale_base();
      "va_canonical":      test_va_canonical();
      default:             super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  virtual function void adjust_l2_response(longint cycle);
    wd_l2_rsp_t rsp = vif.l2_lsu_rsp;
    if (!rsp.valid || rsp.op != RSP_NC_ACK) return;
    nc_acks++;
    if (!nc_ack_error.exists(nc_acks)) return;
    rsp.error = 1;
    vif.l2_lsu_rsp = rsp;
    l2.errors_sent++;
  endfunction

  static function int size_code(int bytes);
    return bytes == 1 ? 0 : bytes == 2 ? 1 : bytes == 4 ? 2 : 3;
  endfunction

  // 64-bit value through a fresh constant slot
  function void wide(wd_tb_gen gen, int rd, logic [63:0] value);
    constant(gen, rd, value, CONST_AREA + 64'(8 * const_slots));
    const_slots++;
  endfunction

  // Random data at the physical location of each doubleword. A location is
  // seeded once, because the initial image cannot change under the program.
  function void seed(wd_tb_gen gen, logic [63:0] vaddr, int bytes);
    for (int i = 0; i < bytes; i += 8) begin
      logic [63:0] key = gen.backing(vaddr + 64'(i));
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      if (seeded.exists(key)) continue;
      seeded[key] = 1;
      gen.memory.write_word(key, value);
      gen.trace.initial_memory.write_word(key, value);
    end
  endfunction

  function wd_tb_map_t leaf(logic [63:0] vaddr, wd_pg_e level, logic [63:0] paddr,
                            logic [7:0] flags, int asid, wd_satp_mode_e mode);
    wd_tb_map_t map;
    map.vaddr = vaddr;
    map.level = level;
    map.paddr = paddr;
    map.flags = flags;
    map.asid  = asid;
    map.mode  = mode;
    return map;
  endfunction

  // The walker takes the new mapping when the record at index asks to start
  function void remap_at(wd_tb_gen gen, int index, wd_tb_map_t map);
    gen.vmap.set(map);
    wd_tb_ptw::changes[index].push_back(map);
  endfunction

  function int write_satp(wd_tb_gen gen, wd_satp_mode_e mode, int asid);
    logic [63:0] value = {4'(mode), 16'(asid), 44'h000_0004_0000};
    int          entry = gen.emit("system", "csrw.satp", 0, 0, 0, 0, 3, 1, 0, value);
    gen.asid = asid;
    gen.mode = mode;
    return entry;
  endfunction

  function int sfence_vma(wd_tb_gen gen, int rs1, int rs2);
    return gen.emit("system", "sfence.vma", 0, rs1, rs2, 0);
  endfunction

  // Privilege and SUM or MXR change, with a flush at its commit
  function int write_status(wd_tb_gen gen, logic [63:0] status);
    int entry = gen.emit("system", "csrw.status", 0, 0, 0, 0, 3, 1, 0, status);
    gen.trace.flush_at_commit[entry] = 1;
    return entry;
  endfunction

  // Loads and stores at one address, through a KNOWN base and a late copy
  function void touch(wd_tb_gen gen, logic [63:0] vaddr, int load_cause, int store_cause);
    wide(gen, 20, vaddr);
    void'(slow_copy(gen, 21, 20, 8));
    if (store_cause < 0) void'(gen.store(22, 20, 8));
    else void'(gen.store_fault(22, 20, 8, store_cause));
    if (load_cause < 0) begin
      void'(gen.load(10, 21, 8));
      void'(gen.load(11, 21, 16));
      void'(gen.load(12, 21, 4, 2, 0));
    end else begin
      void'(gen.load_fault(10, 21, 8, load_cause));
      void'(gen.load_fault(11, 21, 16, load_cause, 2));
    end
    pause(gen);
    if (load_cause < 0) begin
      void'(gen.load(13, 20, 0));
      void'(gen.load(14, 20, 24, 1, 0));
    end else void'(gen.load_fault(13, 20, 0, load_cause));
    if (store_cause < 0) void'(gen.store(23, 21, 24, 2));
    else void'(gen.store_fault(23, 21, 24, store_cause, 2));
  endfunction

  static function int expected_faults(wd_tb_gen gen);
    int count = 0;
    foreach (gen.trace.insns[i]) if (gen.trace.insns[i].exc_cause >= 0) count++;
    return count;
  endfunction

  function void data_registers(wd_tb_gen gen);
    void'(gen.lui(22, $urandom()));
    void'(gen.addi(22, 22, 12'h5a5));
    void'(gen.lui(23, $urandom()));
    void'(gen.addi(23, 23, 12'h3c3));
  endfunction

  task run_checked(wd_tb_gen gen, longint limit = 300000);
    run_gen(gen, limit);
    $display("measure: walks %0d, faults expected %0d, checked %0d", ptw.walks,
             expected_faults(gen), core.exceptions_checked);
    expect_at_least("faults checked", core.exceptions_checked, expected_faults(gen));
  endtask

  // ==========================================================================
  // Store-to-load forwarding inside one 16-byte window
  // ==========================================================================

  function void window_places(ref wd_tb_place_t places[$]);
    for (int size = 1; size <= 8; size *= 2)
      for (int offset = 0; offset + size <= 16; offset++) begin
        wd_tb_place_t place;
        place.size = size;
        place.offset = offset;
        places.push_back(place);
      end
  endfunction

  static function bit places_overlap(wd_tb_place_t a, wd_tb_place_t b);
    return a.offset < b.offset + b.size && b.offset < a.offset + a.size;
  endfunction

  // Older stores to one window, then every load placement of it. With late
  // set the youngest store's address arrives after the loads have performed.
  function void forward_group(wd_tb_gen gen, int window, wd_tb_place_t stores[$],
                              wd_tb_place_t loads[$], bit late, bit hold, int rotate);
    logic [63:0]     address = FWD_AREA + 64'(16 * window);
    int              disp = 16 * (window % 128);
    logic [127:0]    image;
    wd_model_store_t older[$];

    if (window % 128 == 0) void'(gen.load_address(20, address));
    for (int i = 0; i < 16; i += 8) begin
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      gen.memory.write_word(address + 64'(i), value);
      gen.trace.initial_memory.write_word(address + 64'(i), value);
      image[8*i+:64] = value;
    end
    if (hold) void'(hold_commit(gen, 40));
    void'(slow_copy(gen, 21, 20, late ? 60 : 10));

    foreach (stores[s]) begin
      wd_model_store_t store;
      int              data = 22 + (window + s) % 6;
      int              base = late && s == stores.size() - 1 ? 21 : 20;
      void'(gen.store(data, base, disp + stores[s].offset, size_code(stores[s].size)));
      store.offset = stores[s].offset;
      store.size   = stores[s].size;
      store.data   = gen.regs[data];
      older.push_back(store);
    end

    // The program image and the forwarding rule must agree on every load
    for (int k = 0; k < loads.size(); k++) begin
      wd_tb_place_t load = loads[(k + rotate) % loads.size()];
      int           entry = gen.load(10 + k % 6, late ? 20 : 21, disp + load.offset,
                                     size_code(load.size), k % 2);
      logic [63:0]  expected = wd_model_forward(image, older, load.offset, load.size);
      if (gen.trace.insns[entry].memory_value !== expected)
        log.error("model", $sformatf("window %0d load %0d+%0d: program image %h, forwarding rule %h",
                                     window, load.offset, load.size,
                                     gen.trace.insns[entry].memory_value, expected));
    end
  endfunction

  task test_forward_window();
    wd_tb_gen     gen = new("forward_window");
    wd_tb_place_t places[$];
    int           window = 0;
    int           late_groups = 0;
    int           loads = 0;
    int           pairs = 0;
    watchdog = 3000000;
    window_places(places);
    gen.setup();
    for (int r = 22; r < 28; r++) begin
      void'(gen.lui(r, $urandom()));
      void'(gen.alu("mul", r, r, r));
      void'(gen.alu("mul", r, r, r));
    end

    // One older store, data before and after the loads
    foreach (places[s]) begin
      wd_tb_place_t stores[$] = '{places[s]};
      forward_group(gen, window++, stores, places, 0, s % 2 == 0, 0);
      forward_group(gen, window++, stores, places, 1, 1, s);
      late_groups++;
      loads += 2 * places.size();
    end

    // Two overlapping older stores, the younger one late in every fourth group
    foreach (places[a])
      foreach (places[b]) begin
        wd_tb_place_t stores[$];
        bit           late;
        if (!places_overlap(places[a], places[b])) continue;
        stores = '{places[a], places[b]};
        late = pairs % 4 == 3;
        forward_group(gen, window++, stores, places, late, pairs % 2 == 0, pairs);
        late_groups += late;
        loads += places.size();
        pairs++;
      end

    start_block();
    busy_system(0);
    core.bubble_pct = 0;
    load_program(gen.trace);
    run_program(2500000);
    $display("measure: forwarding windows %0d (%0d store pairs), loads %0d, late-store groups %0d, replays %0d",
             window, pairs, loads, late_groups, core.replays);
    expect_at_least("loads checked", core.loads_checked, loads);
    expect_at_least("store pairs", pairs, 983);
    expect_at_least("replays", core.replays, late_groups / 2);
    finish_counters();
  endtask

  // ==========================================================================
  // Modes, page sizes, ASIDs and global pages
  // ==========================================================================

  // Sv39 space of ASID 1, Sv48 space of ASID 2, and a page that both ASIDs
  // map to different frames
  localparam logic [63:0] VA_4K     = 64'h0000_0000_a000_0000;
  localparam logic [63:0] VA_SHARED = 64'h0000_0000_a000_2000;
  localparam logic [63:0] VA_GLOBAL = 64'h0000_0000_a000_8000;
  localparam logic [63:0] VA_2M     = 64'h0000_0000_a020_0000;
  localparam logic [63:0] VA_WIDE   = 64'h0000_0000_a040_0000;
  localparam logic [63:0] VA_1G     = 64'h0000_0000_c000_0000;
  localparam logic [63:0] VA_SKEW   = 64'h0000_0000_a060_0000;
  localparam logic [63:0] VA48_4K   = 64'h0000_4000_0000_3000;
  localparam logic [63:0] VA48_2M   = 64'h0000_4000_0020_0000;
  localparam logic [63:0] VA48_1G   = 64'h0000_4000_4000_0000;
  localparam logic [63:0] VA48_512G = 64'h0000_0100_0000_0000;

  function void regime_maps(wd_tb_gen gen);
    gen.vmap = new();
    gen.vmap.set(leaf(VA_4K, PG_4K, 64'h0000_0555_5000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA_SHARED, PG_4K, 64'h0000_0555_7000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA_SHARED, PG_4K, 64'h0000_0555_9000, PTE_RWAD, 2, SATP_SV48));
    gen.vmap.set(leaf(VA_SHARED, PG_4K, 64'h0000_0555_b000, PTE_RWAD, 2, SATP_SV39));
    gen.vmap.set(leaf(VA_GLOBAL, PG_4K, 64'h0000_0666_6000, PTE_RWAD | PTE_G, 0, SATP_SV39));
    gen.vmap.set(leaf(VA_GLOBAL, PG_4K, 64'h0000_0666_6000, PTE_RWAD | PTE_G, 0, SATP_SV48));
    gen.vmap.set(leaf(VA_2M, PG_2M, 64'h0000_0120_0000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA_WIDE, PG_2M, 64'h0000_4000_0000_0000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA_1G, PG_1G, 64'h0000_0200_0000_0000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA_SKEW, PG_2M, 64'h0000_0123_4000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA48_4K, PG_4K, 64'h0000_0777_7000, PTE_RWAD, 2, SATP_SV48));
    gen.vmap.set(leaf(VA48_2M, PG_2M, 64'h0000_0140_0000, PTE_RWAD, 2, SATP_SV48));
    gen.vmap.set(leaf(VA48_1G, PG_1G, 64'h0000_0300_4000_0000, PTE_RWAD, 2, SATP_SV48));
    gen.vmap.set(leaf(VA48_512G, PG_512G, 64'h0000_0180_0000_0000, PTE_RWAD, 2, SATP_SV48));
    wd_tb_ptw::live = gen.vmap.copy();
  endfunction

  // Low, middle and last doublewords of a page
  function void touch_page(wd_tb_gen gen, logic [63:0] vaddr, wd_pg_e level);
    logic [63:0] bytes = wd_tb_vmap::page_bytes(level);
    logic [63:0] middle = level == PG_4K ? 64'h0 : 64'h1230;
    logic [63:0] points[3] = '{vaddr + 64'h40, vaddr + (bytes >> 1) + middle,
                               vaddr + bytes - 64'h40};
    foreach (points[i]) begin
      seed(gen, points[i], 32);
      touch(gen, points[i], -1, -1);
    end
  endfunction

  task test_tlb_regimes();
    wd_tb_gen gen = new("tlb_regimes");
    int       satp_writes = 0;
    watchdog = 600000;
    gen.setup();
    data_registers(gen);
    regime_maps(gen);
    seed(gen, VA_SHARED + 64'h40, 32);

    // Sv39, ASID 1
    touch_page(gen, VA_4K, PG_4K);
    touch_page(gen, VA_2M, PG_2M);
    touch_page(gen, VA_1G, PG_1G);
    touch_page(gen, VA_GLOBAL, PG_4K);
    touch(gen, VA_SHARED + 64'h40, -1, -1);
    touch(gen, VA_WIDE + 64'h1000, 5, 7);
    touch(gen, VA_SKEW + 64'h2000, 13, 15);
    touch(gen, VA48_4K + 64'h40, 13, 15);

    // Sv48, ASID 2: the shared page maps to another frame
    void'(write_satp(gen, SATP_SV48, 2));
    satp_writes++;
    seed(gen, VA_SHARED + 64'h40, 32);
    touch(gen, VA_SHARED + 64'h40, -1, -1);
    touch_page(gen, VA48_4K, PG_4K);
    touch_page(gen, VA48_2M, PG_2M);
    touch_page(gen, VA48_1G, PG_1G);
    touch_page(gen, VA48_512G, PG_512G);
    touch(gen, VA_GLOBAL + 64'h40, -1, -1);
    touch(gen, VA_4K + 64'h40, 13, 15);

    // Sv39 under ASID 2, then back to ASID 1, where Sv48 addresses fault
    void'(write_satp(gen, SATP_SV39, 2));
    satp_writes++;
    seed(gen, VA_SHARED + 64'h40, 32);
    touch(gen, VA_SHARED + 64'h40, -1, -1);
    touch(gen, VA48_512G + 64'h40, 13, 15);
    void'(write_satp(gen, SATP_SV39, 1));
    satp_writes++;
    touch(gen, VA_SHARED + 64'h40, -1, -1);
    touch(gen, VA_GLOBAL + 64'h40, -1, -1);
    touch(gen, VA_1G + 64'h40, -1, -1);
    touch(gen, VA48_1G + 64'h40, 13, 15);
    void'(gen.load(10, 2, -8));

    run_checked(gen);
    expect_at_least("satp writes completed", core.flushes, satp_writes);
    expect_at_least("loads checked", core.loads_checked, 150);
    finish_counters();
  endtask

  // Addresses whose bits above the walked VPN are not a sign extension must
  // page-fault, although the walk request could not tell them apart
  task test_va_canonical();
    wd_tb_gen gen = new("va_canonical");
    watchdog = 400000;
    gen.setup();
    data_registers(gen);
    regime_maps(gen);
    touch_page(gen, VA_4K, PG_4K);
    touch(gen, VA_4K + 64'h0100_0000_0000_0040, 13, 15);
    touch(gen, VA_4K + 64'h8000_0000_0000_0040, 13, 15);
    void'(write_satp(gen, SATP_SV48, 2));
    touch_page(gen, VA48_4K, PG_4K);
    touch(gen, VA48_4K + 64'h0001_0000_0000_0040, 13, 15);
    touch(gen, VA48_4K + 64'h4000_0000_0000_0040, 13, 15);
    void'(write_satp(gen, SATP_SV39, 1));
    void'(gen.load(10, 2, -8));
    run_checked(gen);
    finish_counters();
  endtask

  // ==========================================================================
  // The four forms of sfence.vma
  // ==========================================================================

  task test_sfence_forms();
    wd_tb_gen    gen = new("sfence_forms");
    logic [63:0] pages[4] = '{64'h0000_0000_a100_0000, 64'h0000_0000_a100_1000,
                              64'h0000_0000_a100_2000, 64'h0000_0000_a100_3000};
    logic [63:0] huge_page = 64'h0000_0000_a120_0000;
    int          entry;
    watchdog = 600000;
    gen.setup();
    gen.vmap = new();
    foreach (pages[i])
      gen.vmap.set(leaf(pages[i], PG_4K, 64'h0000_0510_0000 + 64'(4096 * i), PTE_RWAD, 1,
                        SATP_SV39));
    gen.vmap.set(leaf(huge_page, PG_2M, 64'h0000_0160_0000, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(VA_GLOBAL, PG_4K, 64'h0000_0666_6000, PTE_RWAD | PTE_G, 0, SATP_SV39));
    wd_tb_ptw::live = gen.vmap.copy();
    data_registers(gen);
    void'(gen.addi(19, 0, 1));

    for (int round = 0; round < 2; round++) begin
      // Every form moves a page that the DTLB holds to a new frame
      for (int form = 0; form < 4; form++) begin
        logic [63:0] page = pages[form];
        seed(gen, page + 64'h40, 32);
        touch(gen, page + 64'h40, -1, -1);
        wide(gen, 24, page + 64'h123);
        pause(gen);
        entry = sfence_vma(gen, form[0] ? 24 : 0, form[1] ? 19 : 0);
        remap_at(gen, entry, leaf(page, PG_4K, 64'h0000_0520_0000 + 64'(4096 * (4 * round + form)),
                                  PTE_RWAD, 1, SATP_SV39));
        seed(gen, page + 64'h40, 32);
        touch(gen, page + 64'h40, -1, -1);
      end

      // An address inside a 2 MB page that no access used
      seed(gen, huge_page + 64'h1040, 32);
      seed(gen, huge_page + 64'h1f_f040, 32);
      touch(gen, huge_page + 64'h1040, -1, -1);
      touch(gen, huge_page + 64'h1f_f040, -1, -1);
      wide(gen, 24, huge_page + 64'h15_5678);
      entry = sfence_vma(gen, 24, 0);
      remap_at(gen, entry, leaf(huge_page, PG_2M, 64'h0000_0180_0000 + 64'h0020_0000 * round,
                                PTE_RWAD, 1, SATP_SV39));
      seed(gen, huge_page + 64'h1040, 32);
      seed(gen, huge_page + 64'h1f_f040, 32);
      touch(gen, huge_page + 64'h1040, -1, -1);
      touch(gen, huge_page + 64'h1f_f040, -1, -1);

      // A global page and an address-only sfence
      seed(gen, VA_GLOBAL + 64'h40, 32);
      touch(gen, VA_GLOBAL + 64'h40, -1, -1);
      wide(gen, 24, VA_GLOBAL);
      entry = sfence_vma(gen, 24, 0);
      remap_at(gen, entry, leaf(VA_GLOBAL, PG_4K, 64'h0000_0667_0000 + 64'(4096 * round),
                                PTE_RWAD | PTE_G, 0, SATP_SV39));
      seed(gen, VA_GLOBAL + 64'h40, 32);
      touch(gen, VA_GLOBAL + 64'h40, -1, -1);
    end
    void'(gen.load(10, 2, -8));

    run_checked(gen);
    expect_at_least("sfence.vma completed", core.flushes, 12);
    expect_at_least("loads checked", core.loads_checked, 150);
    finish_counters();
  endtask

  // ==========================================================================
  // Page faults by permission, privilege, SUM and MXR
  // ==========================================================================

  task test_page_fault_kinds();
    wd_tb_gen    gen = new("page_fault_kinds");
    logic [63:0] base = 64'h0000_0000_b000_0000;
    logic [7:0]  flags[8] = '{PTE_RWAD | PTE_U,                         // 0 user
                              PTE_RWAD,                                 // 1 supervisor
                              PTE_V | PTE_X | PTE_A | PTE_D,            // 2 execute only
                              PTE_V | PTE_R | PTE_A | PTE_D,            // 3 read only
                              PTE_V | PTE_W | PTE_A | PTE_D,            // 4 write without read
                              PTE_V | PTE_R | PTE_W | PTE_D,            // 5 not accessed
                              PTE_V | PTE_R | PTE_W | PTE_A,            // 6 not dirty
                              PTE_V | PTE_R | PTE_X | PTE_U | PTE_A | PTE_D};  // 7 user, no write
    logic [63:0] page[9];
    watchdog = 600000;
    gen.setup();
    gen.vmap = new();
    foreach (flags[k]) begin
      page[k] = base + 64'(4096 * k) + 64'h40;
      gen.vmap.set(leaf(base + 64'(4096 * k), PG_4K, 64'h0000_0530_0000 + 64'(4096 * k),
                        flags[k], 1, SATP_SV39));
      seed(gen, page[k], 32);
    end
    data_registers(gen);
    page[8] = base + 64'h0020_0040;
    gen.vmap.set(leaf(base + 64'h0020_0000, PG_2M, 64'h0000_01a0_0000,
                      PTE_V | PTE_R | PTE_W | PTE_D, 1, SATP_SV39));
    wd_tb_ptw::live = gen.vmap.copy();

    // Supervisor, SUM and MXR clear
    touch(gen, page[0], 13, 15);
    touch(gen, page[1], -1, -1);
    touch(gen, page[2], 13, 15);
    touch(gen, page[3], -1, 15);
    touch(gen, page[4], 13, 15);
    touch(gen, page[5], 13, 15);
    touch(gen, page[6], -1, 15);
    touch(gen, page[8], 13, 15);

    // SUM opens user pages to supervisor loads and stores
    void'(write_status(gen, STATUS_S | STATUS_SUM));
    touch(gen, page[0], -1, -1);
    touch(gen, page[7], -1, 15);
    touch(gen, page[2], 13, 15);

    // MXR makes execute-only pages readable
    void'(write_status(gen, STATUS_S | STATUS_SUM | STATUS_MXR));
    touch(gen, page[2], -1, 15);
    touch(gen, page[0], -1, -1);
    void'(write_status(gen, STATUS_S | STATUS_MXR));
    touch(gen, page[0], 13, 15);
    touch(gen, page[2], -1, 15);

    // User mode: bases are formed first, because the constants sit in
    // supervisor pages
    wide(gen, 24, page[0]);
    wide(gen, 25, page[1]);
    wide(gen, 26, page[7]);
    void'(write_status(gen, STATUS_U));
    for (int i = 0; i < 2; i++) begin
      void'(slow_copy(gen, 21, 24, 6));
      void'(gen.store(22, 24, 8));
      void'(gen.load(10, 21, 8));
      void'(gen.load(11, 24, 16, 2));
      void'(gen.load_fault(12, 25, 8, 13));
      void'(gen.store_fault(22, 25, 16, 15));
      void'(gen.load(13, 26, 8));
      void'(gen.store_fault(22, 26, 8, 15, 2));
    end
    void'(write_status(gen, STATUS_U | STATUS_MXR));
    void'(gen.load_fault(12, 25, 24, 13));
    void'(write_status(gen, STATUS_S));
    touch(gen, page[1], -1, -1);
    void'(gen.load(10, 2, -8));

    run_checked(gen);
    expect_at_least("loads checked", core.loads_checked, 60);
    finish_counters();
  endtask

  // ==========================================================================
  // Misaligned AMO, LR and SC
  // ==========================================================================

  function int atomic_fault(wd_tb_gen gen, string klass, string op, int rd, int rs1, int rs2,
                            int size, int cause);
    logic [63:0] address = gen.regs[rs1];
    int          entry = gen.emit(klass, op, rd, rs1, rs2, 0, size, 1, gen.regs[rd], address);
    gen.trace.insns[entry].exc_cause = cause;
    gen.trace.insns[entry].exc_tval = address;
    return entry;
  endfunction

  task test_amo_misaligned();
    wd_tb_gen gen = new("amo_misaligned");
    watchdog = 400000;
    gen.setup();
    for (int round = 0; round < 2; round++) begin
      for (int offset = 1; offset < 8; offset++) begin
        logic [63:0] target = wd_tb_gen::HEAP + 64'h900 + 64'(64 * offset + 16 * round);
        int          size = offset % 4 == 0 ? 3 : 2 + offset % 2;
        string       suffix = size == 3 ? ".d" : ".w";
        void'(gen.load_address(20, target));
        void'(gen.load_address(21, target + 64'(offset)));
        if (round == 1) void'(slow_copy(gen, 21, 21, 10));
        void'(gen.store(12, 20, 8));
        void'(atomic_fault(gen, "amo", {"amoadd", suffix}, 13, 21, 11, size, 6));
        void'(atomic_fault(gen, "amo", {"amoswap", suffix}, 14, 21, 12, size, 6));
        void'(atomic_fault(gen, "lr", {"lr", suffix}, 15, 21, 0, size, 4));
        void'(atomic_fault(gen, "sc", {"sc", suffix}, 16, 21, 12, size, 6));

        // Aligned atomics on the same doubleword still work, and memory shows
        // no trace of the faulting ones
        void'(gen.amo_add(13, 20, 11));
        void'(gen.load(17, 20, 0));
        void'(gen.load(18, 20, 8));
        void'(gen.lr(15, 20));
        void'(gen.sc(16, 20, 12));
        void'(gen.load(17, 20, 0));
      end
    end
    run_checked(gen);
    finish_counters();
  endtask

  // ==========================================================================
  // Non-cacheable accesses and L2 errors
  // ==========================================================================

  task test_nc_errors();
    wd_tb_gen    gen = new("nc_errors");
    logic [63:0] io = wd_tb_ptw::IO_VA + 64'h400;
    int          acks = 0;
    watchdog = 400000;
    gen.setup();
    for (logic [63:0] a = wd_tb_ptw::IO_VA; a < wd_tb_ptw::IO_VA + 64'h1000; a += 8) begin
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      gen.memory.write_word(a, value);
      gen.trace.initial_memory.write_word(a, value);
    end
    void'(gen.load_address(20, io));

    // Every size, aligned, through a KNOWN and a late base
    for (int size = 0; size < 4; size++) begin
      int offset = 64 * size + (1 << size);
      void'(slow_copy(gen, 21, 20, 6));
      void'(gen.store(10 + size, 20, offset, size));
      acks++;
      void'(gen.load(14, 21, offset, size, 0));
      void'(gen.load(15, 20, offset + (1 << size), size, 1));
    end

    // Read errors fail the load, write errors the store
    for (int round = 0; round < 4; round++) begin
      int offset = 64'h200 + 64 * round;
      l2.error_count[line_of(io + 64'(offset))] = 1;
      void'(gen.load_fault(16, 20, offset + 8 * (round % 2), 5, 3 - round % 2));
      void'(gen.load(16, 20, offset + 16));
      acks++;
      nc_ack_error[acks] = 1;
      void'(gen.store_fault(11, 20, offset + 24, 7, round % 4));
      void'(gen.store(12, 20, offset + 32));
      acks++;
      void'(gen.load(17, 20, offset + 32));
    end

    // Misaligned stores and atomics to device memory
    void'(gen.store_fault(11, 20, 64'h302, 7, 2));
    void'(gen.store_fault(11, 20, 64'h311, 7, 1));
    void'(gen.store_fault(11, 20, 64'h324, 7, 3));
    void'(gen.addi(21, 20, 64'h340));
    void'(atomic_fault(gen, "amo", "amoadd.d", 13, 21, 11, 3, 7));
    void'(atomic_fault(gen, "lr", "lr.d", 15, 21, 0, 3, 5));
    void'(atomic_fault(gen, "sc", "sc.d", 16, 21, 12, 3, 7));
    void'(gen.load(17, 20, 64'h340));
    void'(gen.store(12, 20, 64'h348));
    acks++;
    void'(gen.load(18, 20, 64'h348));

    run_checked(gen);
    $display("measure: non-cacheable acknowledgements %0d of %0d expected, error responses %0d",
             nc_acks, acks, l2.errors_sent);
    expect_at_least("loads checked", core.loads_checked, 18);
    finish_counters();
  endtask

  // ==========================================================================
  // Replay of a load whose stale value reached the tracker
  // ==========================================================================

  task test_replay_stale_base();
    wd_tb_gen    gen = new("replay_stale_base");
    logic [63:0] frame;
    int          stale_elims = 0;
    int          stale_claims = 0;
    int          rounds = 16;
    longint      start;
    watchdog = 600000;
    gen.setup();
    void'(gen.addi(2, 2, -1024));
    void'(gen.addi(8, 2, 0));
    frame = gen.regs[2];
    for (int i = 0; i < 128; i++) void'(gen.load(10, 2, 8 * i));
    for (int round = 0; round < rounds; round++) begin
      logic [63:0] old_s0 = frame + 64'(64 * (round % 3));
      logic [63:0] new_s0 = frame + 64'(320 + 64 * (round % 3));
      logic [63:0] old_sp = frame + 64'(192 + 32 * (round % 2));
      logic [63:0] new_sp = frame + 64'(640 + 32 * (round % 2));

      // Old pointers written and committed
      pause(gen);
      void'(gen.load_address(16, old_s0));
      void'(gen.load_address(17, old_sp));
      void'(gen.store(16, 2, 896));
      void'(gen.store(17, 2, 904));
      pause(gen);

      // New pointers through a store whose address arrives late; the loads
      // pass it and the tracker learns their stale values
      void'(gen.load_address(16, new_s0));
      void'(gen.load_address(17, new_sp));
      // The replay is taken only when the held uop commits, so uses decoded
      // after the stores resolve are claimed with the stale bases
      void'(slow_copy(gen, 21, 2, 20));
      void'(gen.store(16, 21, 896));
      void'(gen.store(17, 21, 904));
      void'(hold_commit(gen, 90));
      void'(gen.load(8, 2, 896));
      void'(gen.load(2, 2, 904));
      for (int i = 0; i < 64; i++) void'(gen.addi(18, 18, 1));

      // Uses of s0 and sp: eliminated and claimed with the stale values
      void'(gen.addi(10, 8, 16));
      void'(gen.load(11, 8, 8));
      void'(gen.addi(12, 2, 32));
      void'(gen.load(13, 2, 16));
      void'(gen.load(14, 8, 24, 2));
      void'(gen.store(12, 2, 40));
      void'(gen.load(15, 2, 40));
      void'(gen.alu("or", 19, 8, 0));

      // Uses that write s0 and sp, which every build tracks and so
      // eliminates. The reduced tracking build may leave the uses above to
      // the core, because their destinations are not tracked there.
      void'(gen.addi(8, 8, 8));
      void'(gen.addi(2, 2, 16));

      // Back to the frame
      void'(gen.load_address(2, frame));
      void'(gen.addi(8, 2, 0));
    end

    start_block();
    busy_system(0);
    load_program(gen.trace);
    start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      foreach (core.squashed_now[i]) begin
        wd_tb_uop uop = core.squashed_now[i];
        if (uop.wrong_path) continue;
        if (uop.eliminated && uop.elim_value !== uop.insn.rd_value &&
            (track_all || uop.dec.rd inside {REG_SP, REG_S0}))
          stale_elims++;
        if (uop.claimed && uop.pred_valid && uop.pred.res_possible &&
            uop.pred.vaddr !== uop.insn.address)
          stale_claims++;
      end
      if (cycle - start > 300000 || cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", $sformatf("replay_stale_base not finished, oldest %s",
                                        core.rob.size() > 0 ? core.rob[0].describe() : "none"));
        break;
      end
    end
    repeat (50) step();
    $display("measure: squashed uses eliminated with a stale value %0d, claimed at a stale address %0d, replays %0d",
             stale_elims, stale_claims, core.replays);
    expect_at_least("replays", core.replays, rounds);
    expect_at_least("uses eliminated with a stale value", stale_elims, rounds);
    if (fed && core.early_enabled)
      expect_at_least("loads claimed at a stale address", stale_claims, rounds / 2);
    finish_counters();
  endtask

endclass
