// ============================================================================
// wd_tb_atomic.svh  Atomics whose fills the L2 fails
// ============================================================================

class wd_tb_atomic extends wd_tb_mutants;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "atomic_l2_error": test_atomic_l2_error();
      default:           super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // AMO, LR and SC into L2 errors
  // --------------------------------------------------------------------------

  // x26 becomes a copy of x20 that waits for rd of the atomic, or for the
  // restart after its trap. Younger accesses to the line go through it,
  // because a load issued ahead of the atomic would take the line's one
  // error response.
  function void after_atomic(wd_tb_gen gen, int rd);
    void'(gen.alu("sub", 27, rd, rd));
    void'(gen.alu("add", 26, 20, 27));
  endfunction

  // Each round takes a fresh line that the L2 fails once. An AMO or LR
  // misses on it. An SC sends a request only to upgrade its reserved line,
  // so the line of that round is downgraded by a snoop between LR and SC and
  // only the upgrade fails. A load of the line then shows that memory kept its
  // value, and an SC of a line reserved before the error must fail.
  task test_atomic_l2_error();
    string       ops[9] = '{"amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax",
                            "amominu", "amomaxu"};
    wd_tb_gen    gen = new("atomic_l2_error");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h000b_0000;
    int          faults = 0;
    int          failed_sc = 0;
    watchdog = 600000;
    gen.setup();
    for (int k = 0; k < 2; k++) seed_page(gen, region + 64'(4096 * k));

    for (int round = 0; round < 36; round++) begin
      logic [63:0] target = region + 64'(128 * round) + 64'(8 * (round % 8));
      logic [63:0] other = target + 64;
      string       op = ops[round % 9];
      int          size = round % 2 == 0 ? 3 : 2;
      void'(gen.load_address(20, target));
      void'(gen.load_address(21, other));
      pause(gen);

      case (round % 6)
        // AMO fails, then runs on the line the load brought in
        0: begin
          l2.error_count[line_of(target)] = 1;
          void'(gen.atomic_l2_error("amo", op, 22, 20, 11, size));
          after_atomic(gen, 22);
          void'(gen.load(23, 26, 0, size));
          void'(gen.amo(op, 22, 26, 12, size));
          void'(gen.load(23, 26, 0));
          faults++;
        end

        // LR fails, so the SC after it fails
        1: begin
          l2.error_count[line_of(target)] = 1;
          void'(gen.atomic_l2_error("lr", "lr", 22, 20, 0, size));
          after_atomic(gen, 22);
          void'(gen.sc(23, 26, 11, size));
          void'(gen.load(24, 26, 0, size));
          faults++;
          failed_sc++;
        end

        // A failed AMO clears the reservation of another line
        2: begin
          l2.error_count[line_of(target)] = 1;
          void'(gen.lr(22, 21, size));
          void'(gen.atomic_l2_error("amo", op, 23, 20, 11, size));
          after_atomic(gen, 23);
          void'(gen.sc(24, 21, 12, size));
          void'(gen.load(25, 21, 0));
          void'(gen.load(25, 26, 0, size));
          faults++;
          failed_sc++;
        end

        // A failed LR clears the reservation of another line
        3: begin
          l2.error_count[line_of(target)] = 1;
          void'(gen.lr(22, 21, size));
          void'(gen.atomic_l2_error("lr", "lr", 23, 20, 0, size));
          after_atomic(gen, 23);
          void'(gen.sc(24, 21, 12, size));
          void'(gen.load(25, 21, 0));
          void'(gen.load(25, 26, 0, size));
          faults++;
          failed_sc++;
        end

        // LR fails, then LR and SC of the same line succeed
        4: begin
          l2.error_count[line_of(target)] = 1;
          void'(gen.atomic_l2_error("lr", "lr", 22, 20, 0, size));
          after_atomic(gen, 22);
          void'(gen.lr(22, 26, size));
          void'(gen.sc(23, 26, 12, size));
          void'(gen.load(24, 26, 0));
          faults++;
        end

        // The SC waits behind a long uop while a snoop downgrades its line,
        // then fails on the upgrade, and a second SC finds no reservation
        default: begin
          int entry;
          l2.upgrade_error_count[line_of(target)] = 1;
          entry = gen.lr(22, 20, size);
          snoop_after(gen, entry, target, 100, 1);
          void'(hold_commit(gen, 200));
          void'(gen.atomic_l2_error("sc", "sc", 23, 20, 11, size));
          after_atomic(gen, 23);
          void'(gen.load(24, 26, 0, size));
          void'(gen.sc(23, 26, 12, size));
          void'(gen.load(24, 26, 0));
          faults++;
          failed_sc++;
        end
      endcase
    end

    run_gen(gen, 600000);
    $display("measure: %0d atomics failed by the L2, %0d SC expected to fail, %0d error responses",
             faults, failed_sc, l2.errors_sent);
    expect_at_least("access faults checked", core.exceptions_checked, faults);
    expect_at_least("error responses", l2.errors_sent, faults);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - faults);
    finish_counters();
  endtask

endclass
