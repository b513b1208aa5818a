// ============================================================================
// wd_rvt_checker.sv  Tracker and checkpoint assertions
// ============================================================================
// bind wd_rvt wd_rvt_checker #(.TRACK_ALL_GPRS(TRACK_ALL_GPRS), .NUM_CKPT(NUM_CKPT)) u_checker (.*);

module wd_rvt_checker
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit          TRACK_ALL_GPRS = 1'b1,
    parameter int unsigned NUM_CKPT       = NUM_CKPTS
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        core_rvt_dec_fire_d,
    input wd_dec_uop_t [DEC_WIDTH-1:0] core_rvt_dec_uop_d,
    input wd_learn_t   [NUM_LEARN-1:0] all_rvt_learn,
    input wd_commit_t                  core_rvt_commit,
    input wd_recover_t                 core_rvt_recover,
    input wd_flush_t                   core_rvt_flush,
    input wd_ctrl_t                    regs_rvt_ctrl,
    input wd_kill_t                    rvt_all_kill,
    input wd_elim_t    [DEC_WIDTH-1:0] rvt_core_elim_t2,
    input wd_t2_mem_t  [DEC_WIDTH-1:0] rvt_eau_mem_t2,

    // Internal state of wd_rvt
    input wd_rvt_entry_t [NUM_GPRS-1:0] lvt_rvt_entry,
    input ver_t          [NUM_GPRS-1:0] lvt_rvt_ver,
    input wd_ckpt_row_t                 ckpt_rvt_rd_row,
    input logic                         ckpt_rvt_rd_valid
);

  // ==========================================================================
  // Interface rules
  // ==========================================================================

  logic kill;

  assign kill = core_rvt_recover.valid || core_rvt_flush.valid;

  // A recovery names a checkpoint written since the last flush
  assert_recover_ckpt_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvt_all_kill.recover |-> ckpt_rvt_rd_valid);

  assert_kill_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(rvt_all_kill.recover && rvt_all_kill.flush));

  // The core holds decode in a kill cycle
  assert_no_decode_in_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |-> !core_rvt_dec_fire_d);

  // One writeback per producer and cycle
  for (genvar port_a = 0; port_a < NUM_LEARN; port_a++) begin : g_learn_a
    for (genvar port_b = port_a + 1; port_b < NUM_LEARN; port_b++) begin : g_learn_b
      assert_learn_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (all_rvt_learn[port_a].valid && all_rvt_learn[port_b].valid &&
                        (all_rvt_learn[port_a].rd != '0) && (all_rvt_learn[port_b].rd != '0)) |->
                       (all_rvt_learn[port_a].rob_tag != all_rvt_learn[port_b].rob_tag));
    end
  end

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_slot
    // Immediates of addi and memory uops arrive sign-extended from 12 bits
    assert_imm12 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (core_rvt_dec_fire_d && core_rvt_dec_uop_d[slot].valid &&
                      ((core_rvt_dec_uop_d[slot].op == OP_ADDI) ||
                       (core_rvt_dec_uop_d[slot].op == OP_LOAD) ||
                       (core_rvt_dec_uop_d[slot].op == OP_STORE))) |->
                     ((core_rvt_dec_uop_d[slot].imm[IMM_W-1:11] == '0) ||
                      (core_rvt_dec_uop_d[slot].imm[IMM_W-1:11] == '1)));

    assert_elim_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rvt_core_elim_t2[slot].valid |->
                     (regs_rvt_ctrl.elim_en && (rvt_core_elim_t2[slot].rd != '0) && !kill));

    // An AMO or SC has no resolution cause but may have an address
    assert_mem_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (rvt_eau_mem_t2[slot].valid && (rvt_eau_mem_t2[slot].res_cause != RES_INELIGIBLE))
                     |-> (rvt_eau_mem_t2[slot].addr_known == (rvt_eau_mem_t2[slot].res_cause == RES_EARLY)));

    assert_mem_atomic_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (rvt_eau_mem_t2[slot].valid && (rvt_eau_mem_t2[slot].res_cause == RES_INELIGIBLE)
                      && rvt_eau_mem_t2[slot].addr_known) |-> rvt_eau_mem_t2[slot].is_store);

    assert_mem_untracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (rvt_eau_mem_t2[slot].valid && (rvt_eau_mem_t2[slot].res_cause == RES_UNTRACKED)) |->
                     !is_tracked(
        rvt_eau_mem_t2[slot].base, TRACK_ALL_GPRS
    ));
  end

  // During reset nothing leaves the tracker
  assert_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
                   ((rvt_core_elim_t2[0].valid | rvt_core_elim_t2[1].valid |
                     rvt_core_elim_t2[2].valid | rvt_core_elim_t2[3].valid |
                     rvt_eau_mem_t2[0].valid | rvt_eau_mem_t2[1].valid |
                     rvt_eau_mem_t2[2].valid | rvt_eau_mem_t2[3].valid) == 1'b0));

  // ==========================================================================
  // Checkpoint invariants
  // ==========================================================================

  // x0 is always KNOWN zero, and after a recovery every register carries
  // the version saved in the checkpoint
  assert_x0_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (lvt_rvt_entry[0].state == RS_KNOWN) &&
                   (lvt_rvt_entry[0].raw + lvt_rvt_entry[0].delta == '0));

  for (genvar reg_idx = 1; reg_idx < NUM_GPRS; reg_idx++) begin : g_reg
    if (is_tracked(gpr_t'(reg_idx), TRACK_ALL_GPRS)) begin : g_tracked
      assert_version_restored :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       rvt_all_kill.recover |=>
                       (lvt_rvt_ver[reg_idx] == $past(
          ckpt_rvt_rd_row.ver[reg_idx]
      )));
    end else begin : g_untracked
      assert_untracked_unknown :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       lvt_rvt_entry[reg_idx].state == RS_UNKNOWN);
    end
  end

  // ==========================================================================
  // Soundness against the in-order shadow
  // ==========================================================================

  // The shadow replays the decode stream in program order at T2. A uop the
  // tracker cannot compute takes the value delivered for it on a learn port,
  // stale load data included, and a trackable uop is computed from its shadow
  // sources. Until its producer delivers, a register is SYM (producer tag plus
  // offset). UNRES covers registers with no value after reset or a flush.
  typedef enum logic [1:0] {
    SH_UNRES = 2'd0,
    SH_SYM   = 2'd1,
    SH_KNOWN = 2'd2
  } sh_state_e;

  typedef struct packed {
    sh_state_e state;
    rob_tag_t  tag;
    xlen_t     value;
  } sh_entry_t;

  // Versions counted without wrap
  localparam int unsigned WIDE_VER_W = 32;
  localparam int unsigned VER_RANGE = 1 << VER_W;

  typedef logic [WIDE_VER_W-1:0] wide_ver_t;

  sh_entry_t   [ NUM_GPRS-1:0]               shadow_q;
  sh_entry_t   [NUM_CKPTS-1:0][NUM_GPRS-1:0] ck_shadow_q;
  wide_ver_t   [ NUM_GPRS-1:0]               wide_ver_q;
  wide_ver_t   [NUM_CKPTS-1:0][NUM_GPRS-1:0] ck_wide_ver_q;
  logic        [NUM_CKPTS-1:0]               ck_live_q;
  rob_tag_t    [NUM_CKPTS-1:0]               ck_tag_q;
  logic                                      youngest_valid_q;
  rob_tag_t                                  youngest_tag_q;

  // Decode stream re-timed to T2
  logic                                      pipe_valid_q   [2];
  wd_dec_uop_t [DEC_WIDTH-1:0]               pipe_uop_q     [2];

  // The commit port gives the oldest tag after this cycle's commits, so a
  // learn is aged against the oldest tag at the start of its cycle. A uop can
  // write back and commit in the same cycle.
  rob_tag_t oldest_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_start_q <= '0;
    end else if (core_rvt_commit.oldest_valid) begin
      oldest_start_q <= core_rvt_commit.oldest_tag;
    end
  end

  function automatic logic squashed(rob_tag_t tag);
    return core_rvt_flush.valid ||
        (core_rvt_recover.valid && is_younger(tag, core_rvt_recover.rob_tag, oldest_start_q));
  endfunction

  function automatic sh_entry_t resolve(sh_entry_t entry, rob_tag_t tag, xlen_t value);
    sh_entry_t result;
    result = entry;
    if ((entry.state == SH_SYM) && (entry.tag == tag)) begin
      result.state = SH_KNOWN;
      result.value = value + entry.value;
    end
    return result;
  endfunction

  // Result of one uop from the shadow state before it
  function automatic sh_entry_t slot_result(wd_dec_uop_t uop, sh_entry_t [NUM_GPRS-1:0] sh);
    sh_entry_t src;
    sh_entry_t res;
    logic      link;
    xlen_t     imm;
    src  = sh[uop.rs1];
    imm  = '0;
    link = 1'b0;
    res  = '{state: SH_SYM, tag: uop.rob_tag, value: '0};
    case (uop.op)
      OP_ADDI: begin
        link = 1'b1;
        imm  = {{(XLEN - 12) {uop.imm[11]}}, uop.imm[11:0]};
      end
      OP_LUI: begin
        res = '{state: SH_KNOWN, tag: '0, value: {{(XLEN - IMM_W) {uop.imm[IMM_W-1]}}, uop.imm}};
      end
      OP_AUIPC: begin
        res = '{
            state: SH_KNOWN,
            tag: '0,
            value: uop.pc + {{(XLEN - IMM_W) {uop.imm[IMM_W-1]}}, uop.imm}
        };
      end
      OP_ADD, OP_OR, OP_XOR, OP_SUB: begin
        if (uop.rs2 == '0) begin
          link = 1'b1;
        end else if ((uop.rs1 == '0) && ((uop.op == OP_ADD) || (uop.op == OP_OR))) begin
          link = 1'b1;
          src  = sh[uop.rs2];
        end
      end
      OP_AND: begin
        if ((uop.rs1 == '0) || (uop.rs2 == '0)) begin
          res = '{state: SH_KNOWN, tag: '0, value: '0};
        end
      end
      default: begin
      end
    endcase
    if (link && (src.state == SH_KNOWN)) begin
      res = '{state: SH_KNOWN, tag: '0, value: src.value + imm};
    end else if (link && (src.state == SH_SYM)) begin
      res = '{state: SH_SYM, tag: src.tag, value: src.value + imm};
    end
    return res;
  endfunction

  function automatic logic slot_writes(wd_dec_uop_t uop);
    return uop.valid && (uop.rd != '0) && (uop.op != OP_STORE) && (uop.op != OP_FENCE) &&
        (uop.op != OP_NONE) && !((uop.op == OP_LOAD) && uop.fp);
  endfunction

  // A branch leaves the window when the commit point passes it
  function automatic logic branch_retired(rob_tag_t tag);
    rob_tag_t branch_age;
    rob_tag_t youngest_age;
    branch_age   = tag - core_rvt_commit.oldest_tag;
    youngest_age = youngest_tag_q - core_rvt_commit.oldest_tag;
    return !core_rvt_commit.oldest_valid || !youngest_valid_q || (branch_age > youngest_age);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_GPRS; r++) begin
        shadow_q[r] <= '{state: (r == 0) ? SH_KNOWN : SH_UNRES, tag: '0, value: '0};
      end
      wide_ver_q       <= '0;
      ck_live_q        <= '0;
      youngest_valid_q <= 1'b0;
      pipe_valid_q[0]  <= 1'b0;
      pipe_valid_q[1]  <= 1'b0;
    end else begin
      sh_entry_t [ NUM_GPRS-1:0]               sh;
      sh_entry_t [NUM_CKPTS-1:0][NUM_GPRS-1:0] ck;
      wide_ver_t [ NUM_GPRS-1:0]               ver;
      wide_ver_t [NUM_CKPTS-1:0][NUM_GPRS-1:0] ck_ver;
      logic      [NUM_CKPTS-1:0]               live;
      sh     = shadow_q;
      ck     = ck_shadow_q;
      ver    = wide_ver_q;
      ck_ver = ck_wide_ver_q;
      live   = ck_live_q;

      // delivered values
      for (int port = 0; port < NUM_LEARN; port++) begin
        if (all_rvt_learn[port].valid && (all_rvt_learn[port].rd != '0) && !squashed(
                all_rvt_learn[port].rob_tag
            )) begin
          for (int r = 1; r < NUM_GPRS; r++) begin
            sh[r] = resolve(sh[r], all_rvt_learn[port].rob_tag, all_rvt_learn[port].value);
          end
          for (int c = 0; c < NUM_CKPTS; c++) begin
            for (int r = 1; r < NUM_GPRS; r++) begin
              ck[c][r] = resolve(ck[c][r], all_rvt_learn[port].rob_tag, all_rvt_learn[port].value);
            end
          end
        end
      end

      // checkpoints leave the window at commit
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (live[c] && branch_retired(ck_tag_q[c])) live[c] = 1'b0;
      end

      if (core_rvt_flush.valid) begin
        for (int r = 1; r < NUM_GPRS; r++) sh[r].state = SH_UNRES;
        sh[REG_SP] = '{state: SH_KNOWN, tag: '0, value: core_rvt_flush.sp};
        sh[REG_S0] = '{state: SH_KNOWN, tag: '0, value: core_rvt_flush.s0};
        sh[REG_GP] = '{state: SH_KNOWN, tag: '0, value: core_rvt_flush.gp};
        sh[REG_TP] = '{state: SH_KNOWN, tag: '0, value: core_rvt_flush.tp};
        live = '0;
        youngest_valid_q <= 1'b0;
        pipe_valid_q[0] <= 1'b0;
        pipe_valid_q[1] <= 1'b0;
      end else if (core_rvt_recover.valid) begin
        sh  = ck[core_rvt_recover.ckpt_id];
        ver = ck_ver[core_rvt_recover.ckpt_id];
        for (int c = 0; c < NUM_CKPTS; c++) begin
          if (live[c] && is_younger(
                  ck_tag_q[c], core_rvt_recover.rob_tag, core_rvt_commit.oldest_tag
              )) begin
            live[c] = 1'b0;
          end
        end
        youngest_tag_q <= core_rvt_recover.rob_tag;
        pipe_valid_q[0] <= 1'b0;
        pipe_valid_q[1] <= 1'b0;
      end else begin
        if (pipe_valid_q[1]) begin
          for (int slot = 0; slot < DEC_WIDTH; slot++) begin
            wd_dec_uop_t uop;
            sh_entry_t   res;
            logic        writes;
            uop    = pipe_uop_q[1][slot];
            res    = slot_result(uop, sh);
            writes = slot_writes(uop);
            if (writes) begin
              sh[uop.rd]  = res;
              ver[uop.rd] = ver[uop.rd] + wide_ver_t'(1);
            end
            sh[0] = '{state: SH_KNOWN, tag: '0, value: '0};
            if (uop.valid && uop.branch) begin
              ck[uop.ckpt_id]       = sh;
              ck_ver[uop.ckpt_id]   = ver;
              live[uop.ckpt_id]     = 1'b1;
              ck_tag_q[uop.ckpt_id] <= uop.rob_tag;
            end
          end
        end
        if (core_rvt_dec_fire_d) begin
          for (int slot = 0; slot < DEC_WIDTH; slot++) begin
            if (core_rvt_dec_uop_d[slot].valid) begin
              youngest_valid_q <= 1'b1;
              youngest_tag_q   <= core_rvt_dec_uop_d[slot].rob_tag;
            end
          end
        end
        pipe_valid_q[1] <= pipe_valid_q[0];
        pipe_uop_q[1]   <= pipe_uop_q[0];
        pipe_valid_q[0] <= core_rvt_dec_fire_d;
        pipe_uop_q[0]   <= core_rvt_dec_uop_d;
      end
      shadow_q      <= sh;
      ck_shadow_q   <= ck;
      wide_ver_q    <= ver;
      ck_wide_ver_q <= ck_ver;
      ck_live_q     <= live;
    end
  end

  // Shadow results of the group in T2. Learns of this cycle are left out,
  // which can only leave a result without a value.
  sh_entry_t [DEC_WIDTH-1:0] t2_shadow_result;

  always_comb begin
    sh_entry_t [NUM_GPRS-1:0] sh;
    sh = shadow_q;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      t2_shadow_result[slot] = slot_result(pipe_uop_q[1][slot], sh);
      if (slot_writes(pipe_uop_q[1][slot])) sh[pipe_uop_q[1][slot].rd] = t2_shadow_result[slot];
      sh[0] = '{state: SH_KNOWN, tag: '0, value: '0};
    end
  end

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_elim
    assert_elim_in_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rvt_core_elim_t2[slot].valid |->
                     (pipe_valid_q[1] && pipe_uop_q[1][slot].valid &&
                      (rvt_core_elim_t2[slot].rob_tag == pipe_uop_q[1][slot].rob_tag)));

    assert_elim_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (rvt_core_elim_t2[slot].valid &&
                      (t2_shadow_result[slot].state == SH_KNOWN)) |->
                     (rvt_core_elim_t2[slot].value == t2_shadow_result[slot].value));
  end

  // ==========================================================================
  // Learn completeness
  // ==========================================================================

  // A learn that survives its cycle leaves no register waiting on its tag two
  // cycles later. No uop can reuse the tag and reach T2 within that window.
  logic     [NUM_LEARN-1:0] learn_taken;
  logic     [NUM_LEARN-1:0] learn_taken_q    [2];
  rob_tag_t [NUM_LEARN-1:0] learn_taken_tag_q[2];

  always_comb begin
    for (int port = 0; port < NUM_LEARN; port++) begin
      learn_taken[port] = all_rvt_learn[port].valid && (all_rvt_learn[port].rd != '0) &&
                          !squashed(all_rvt_learn[port].rob_tag);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_taken_q[0] <= '0;
      learn_taken_q[1] <= '0;
    end else begin
      learn_taken_q[0] <= learn_taken;
      learn_taken_q[1] <= learn_taken_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_LEARN; port++) begin
      learn_taken_tag_q[0][port] <= all_rvt_learn[port].rob_tag;
    end
    learn_taken_tag_q[1] <= learn_taken_tag_q[0];
  end

  function automatic logic waits_on(rob_tag_t tag);
    logic result;
    result = 1'b0;
    for (int r = 1; r < NUM_GPRS; r++) begin
      if ((lvt_rvt_entry[r].state == RS_PENDING) && (lvt_rvt_entry[r].tag == tag)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  for (genvar port = 0; port < NUM_LEARN; port++) begin : g_taken
    assert_learn_applied :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     learn_taken_q[1][port] |-> !waits_on(learn_taken_tag_q[1][port]));
  end

  for (genvar reg_idx = 1; reg_idx < NUM_GPRS; reg_idx++) begin : g_sound
    if (is_tracked(gpr_t'(reg_idx), TRACK_ALL_GPRS)) begin : g_tracked
      assert_known_sound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       ((lvt_rvt_entry[reg_idx].state == RS_KNOWN) &&
                        (shadow_q[reg_idx].state == SH_KNOWN)) |->
                       (lvt_rvt_entry[reg_idx].raw + lvt_rvt_entry[reg_idx].delta ==
                        shadow_q[reg_idx].value));

      assert_version_counts_writes :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       lvt_rvt_ver[reg_idx] == ver_t'(wide_ver_q[reg_idx]));

      // An 8-bit version compares exactly while fewer writes than its range
      // separate a live checkpoint from the current state
      for (genvar ckpt = 0; ckpt < NUM_CKPTS; ckpt++) begin : g_ckpt
        assert_version_window :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         ck_live_q[ckpt] |->
                         ((wide_ver_q[reg_idx] - ck_wide_ver_q[ckpt][reg_idx]) < VER_RANGE));
      end
    end
  end

endmodule
