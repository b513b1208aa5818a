// ============================================================================
// wd_rvt_formal.sv  Tracker soundness harness with shadow register file
// ============================================================================

module wd_rvt_formal
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit          TRACK_ALL  = 1'b0,
    parameter int unsigned TAG_W      = 3,
    parameter int unsigned LEARN_USED = 3,
    parameter int unsigned VAL_W      = 4,
    parameter int unsigned SLOTS      = 1
) (
    input logic clk_i,

    // Free choices, legalized below
    input logic                             any_dec,
    input logic [ DEC_WIDTH-1:0]            any_slot,
    input logic [ DEC_WIDTH-1:0][      2:0] any_op,
    input logic [ DEC_WIDTH-1:0][      1:0] any_rd,
    input logic [ DEC_WIDTH-1:0][      1:0] any_rs1,
    input logic [ DEC_WIDTH-1:0][      1:0] any_rs2,
    input logic [ DEC_WIDTH-1:0][     11:0] any_imm,
    input logic [ DEC_WIDTH-1:0][VAL_W-1:0] any_value,
    input logic [LEARN_USED-1:0]            any_learn,
    input logic [LEARN_USED-1:0][TAG_W-1:0] any_learn_tag,
    input logic [     VAL_W-1:0]            any_bogus_value,
    input logic                             any_commit,
    input logic                             any_recover,
    input logic                             any_recover_ckpt,
    input logic                             any_flush,
    input logic [           3:0][VAL_W-1:0] any_flush_value,
    input logic                             any_elim_en
);

  // ==========================================================================
  // Reduced sizes
  // ==========================================================================

  // Reduced sizes: 2**TAG_W tags, two checkpoints, registers x0, sp, s0 and
  // a5, SLOTS uops a group. Learns use two core ports and one LSU port (4),
  // which may also carry wrong-path results in a kill cycle.
  // Every operation the harness issues is an add, a copy, a constant or a
  // bitwise op, so the low VAL_W bits of each result depend on the low VAL_W
  // bits of the operands only. The shadow therefore keeps VAL_W bits, and the
  // upper bits of every DUT datapath fall out of the cone of the assertions.
  // With SLOTS above 1 a chain inside a group is proved, but the solver
  // reaches a few cycles only, so that task stays outside CI. Valid slots
  // are kept contiguous from slot 0, as the decode port requires.
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned CKPTS = 2;
  localparam int unsigned SHADOW_REGS = 4;
  localparam int unsigned LSU_PORT = 2;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [VAL_W-1:0] val_t;
  typedef val_t [SHADOW_REGS-1:0] shadow_t;

  function automatic gpr_t arch_reg(logic [1:0] idx);
    case (idx)
      2'd0:    return 5'd0;
      2'd1:    return REG_SP;
      2'd2:    return REG_S0;
      default: return 5'd15;
    endcase
  endfunction

  function automatic int unsigned port_of(int unsigned used);
    return (used < 2) ? used : NUM_WB_PORTS;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic [1:0] reset_count = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = reset_count != 2'd0;

  // ==========================================================================
  // In-flight tags
  // ==========================================================================

  logic    [  TAG_W:0] head_q;
  logic    [  TAG_W:0] tail_q;
  logic    [ TAGS-1:0] live_q;
  logic    [ TAGS-1:0] writer_q;
  logic    [ TAGS-1:0] branch_q;
  logic    [ TAGS-1:0] done_q;
  logic    [ TAGS-1:0] elim_q;
  logic    [ TAGS-1:0] wb_q;
  val_t    [ TAGS-1:0] value_q;
  logic    [ TAGS-1:0] ckpt_of_q;

  shadow_t             dec_shadow_q;
  shadow_t             t2_shadow_q;
  shadow_t [CKPTS-1:0] ck_dec_shadow_q;
  shadow_t [CKPTS-1:0] ck_t2_shadow_q;
  logic    [CKPTS-1:0] ck_busy_q;
  logic    [CKPTS-1:0] ck_written_q;
  tag_t    [CKPTS-1:0] ck_tag_q;

  function automatic logic [TAG_W:0] age(tag_t tag);
    return {1'b0, tag - head_q[TAG_W-1:0]};
  endfunction

  function automatic logic in_flight(tag_t tag);
    return age(tag) < (tail_q - head_q);
  endfunction

  // ==========================================================================
  // Kill
  // ==========================================================================

  logic recover_ok;
  logic recover_v;
  tag_t recover_tag;
  logic flush_v;

  assign recover_ok = ck_busy_q[any_recover_ckpt] && ck_written_q[any_recover_ckpt] && in_flight(
      ck_tag_q[any_recover_ckpt]
  );
  assign flush_v = rst_n && any_flush;
  assign recover_v = rst_n && any_recover && recover_ok && !flush_v;
  assign recover_tag = ck_tag_q[any_recover_ckpt];

  function automatic logic squashed_now(tag_t tag);
    return flush_v || (recover_v && (age(tag) > age(recover_tag)));
  endfunction

  // ==========================================================================
  // Commit
  // ==========================================================================

  tag_t oldest;
  logic commit_v;

  assign oldest = head_q[TAG_W-1:0];
  assign commit_v = rst_n && !flush_v && any_commit && (tail_q != head_q) && done_q[oldest] &&
                    (!writer_q[oldest] || elim_q[oldest] || wb_q[oldest]) &&
                    !(recover_v && (oldest == recover_tag));

  // ==========================================================================
  // Learns
  // ==========================================================================

  wd_learn_t [ NUM_LEARN-1:0] learn;
  logic      [LEARN_USED-1:0] learn_fire;

  // A producer writes back only after its own T2, once it is known not to be
  // eliminated, and never after it was squashed. The LSU port may also show a
  // squashed load with a wrong value in the kill cycle.
  always_comb begin
    learn = '0;
    for (int used = 0; used < LEARN_USED; used++) begin
      tag_t tag;
      logic legal;
      logic bogus;
      tag = any_learn_tag[used];
      legal = in_flight(tag) && done_q[tag] && writer_q[tag] && !elim_q[tag] && !squashed_now(tag);
      bogus = (used == LSU_PORT) && in_flight(tag) && squashed_now(tag);
      learn_fire[used] = rst_n && any_learn[used] && (legal || bogus);
      learn[port_of(used)].valid = learn_fire[used];
      learn[port_of(used)].rob_tag = rob_tag_t'(tag);
      learn[port_of(used)].rd = REG_SP;
      learn[port_of(used)].value = XLEN'(legal ? value_q[tag] : any_bogus_value);
    end
  end

  // ==========================================================================
  // Decode group and its true values
  // ==========================================================================

  wd_dec_uop_t [DEC_WIDTH-1:0] dec_uop;
  logic        [DEC_WIDTH-1:0] slot_valid;
  logic        [DEC_WIDTH-1:0] slot_writer;
  logic        [DEC_WIDTH-1:0] slot_branch;
  logic        [DEC_WIDTH-1:0] slot_ckpt;
  logic        [DEC_WIDTH-1:0] slot_chain;
  val_t        [DEC_WIDTH-1:0] slot_value;
  shadow_t     [DEC_WIDTH-1:0] slot_shadow;
  logic        [          2:0] slot_count;
  logic                        dec_fire;
  logic        [    CKPTS-1:0] ck_claim;

  always_comb begin
    shadow_t shadow;
    logic [2:0] count;
    logic [CKPTS-1:0] claim;
    logic contiguous;
    logic prev_writer;
    logic [1:0] prev_rd;
    shadow      = dec_shadow_q;
    count       = '0;
    claim       = '0;
    contiguous  = 1'b1;
    prev_writer = 1'b0;
    prev_rd     = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      wd_dec_uop_t uop;
      val_t        src_a;
      val_t        src_b;
      val_t        imm12;
      uop               = '0;
      uop.valid         = any_slot[slot] && (slot < SLOTS) && contiguous;
      uop.rd            = arch_reg(any_rd[slot]);
      uop.rs1           = arch_reg(any_rs1[slot]);
      uop.rs2           = arch_reg(any_rs2[slot]);
      uop.imm           = {{(IMM_W - 12) {any_imm[slot][11]}}, any_imm[slot]};
      uop.pc            = 64'h0000_0000_8000_0000 + 64'(16 * slot);
      uop.rob_tag       = rob_tag_t'(tail_q[TAG_W-1:0] + tag_t'(count));
      uop.size          = SIZE_D;
      src_a             = shadow[any_rs1[slot]];
      src_b             = shadow[any_rs2[slot]];
      imm12             = val_t'({{(XLEN - 12) {any_imm[slot][11]}}, any_imm[slot]});
      slot_value[slot]  = any_value[slot];
      slot_branch[slot] = 1'b0;
      slot_ckpt[slot]   = 1'b0;
      case (any_op[slot])
        3'd0: begin
          uop.op = OP_ADDI;
          slot_value[slot] = src_a + imm12;
        end
        3'd1: uop.op = OP_OTHER;
        3'd2: uop.op = OP_LOAD;
        3'd3: begin
          uop.op = OP_OTHER;
          uop.rd = '0;
          if (!ck_busy_q[0] && !claim[0]) begin
            uop.branch = 1'b1;
            uop.ckpt_id = '0;
            slot_ckpt[slot] = 1'b0;
            claim[0] = uop.valid;
          end else if (!ck_busy_q[1] && !claim[1]) begin
            uop.branch = 1'b1;
            uop.ckpt_id = ckpt_id_t'(1);
            slot_ckpt[slot] = 1'b1;
            claim[1] = uop.valid;
          end
          slot_branch[slot] = uop.branch;
        end
        3'd4: begin
          uop.op = OP_ADD;
          slot_value[slot] = src_a + src_b;
        end
        3'd5: begin
          uop.op = OP_LUI;
          uop.imm = {{(IMM_W - 24) {any_imm[slot][11]}}, any_imm[slot], 12'd0};
          slot_value[slot] = uop.imm[VAL_W-1:0];
        end
        3'd6: begin
          uop.op = OP_AND;
          slot_value[slot] = src_a & src_b;
        end
        default: begin
          uop.op = OP_SUB;
          slot_value[slot] = src_a - src_b;
        end
      endcase
      slot_valid[slot]  = uop.valid;
      contiguous        = uop.valid;
      slot_writer[slot] = uop.valid && (uop.rd != '0);
      slot_chain[slot]  = uop.valid && (uop.op == OP_ADDI) && prev_writer &&
                          (any_rs1[slot] == prev_rd);
      prev_writer       = slot_writer[slot];
      prev_rd           = any_rd[slot];
      if (slot_writer[slot]) shadow[any_rd[slot]] = slot_value[slot];
      shadow[0]         = '0;
      slot_shadow[slot] = shadow;
      if (uop.valid) count = count + 3'd1;
      dec_uop[slot] = uop;
    end
    slot_count = count;
    ck_claim   = claim;
  end

  // Room for the whole group; the group is dropped in a kill cycle
  assign dec_fire = rst_n && any_dec && !flush_v && !recover_v &&
                    (({1'b0, tail_q - head_q} + (TAG_W + 2)'(slot_count)) <= (TAG_W + 2)'(TAGS));

  // ==========================================================================
  // Pipeline copy for the shadow at T2
  // ==========================================================================

  logic        [          1:0][DEC_WIDTH-1:0]      pipe_valid_q;
  logic        [          1:0][DEC_WIDTH-1:0][1:0] pipe_rd_q;
  logic        [          1:0][DEC_WIDTH-1:0]      pipe_writer_q;
  logic        [          1:0][DEC_WIDTH-1:0]      pipe_branch_q;
  logic        [          1:0][DEC_WIDTH-1:0]      pipe_ckpt_q;
  tag_t        [          1:0][DEC_WIDTH-1:0]      pipe_tag_q;
  logic        [          1:0][DEC_WIDTH-1:0]      pipe_chain_q;

  // ==========================================================================
  // DUT
  // ==========================================================================

  wd_alloc_t   [DEC_WIDTH-1:0]                     alloc;
  wd_tails_t   [DEC_WIDTH-1:0]                     tails;
  wd_commit_t                                      commit;
  wd_recover_t                                     recover;
  wd_flush_t                                       flush;
  wd_ctrl_t                                        ctrl;
  wd_kill_t                                        kill;
  wd_elim_t    [DEC_WIDTH-1:0]                     elim;
  wd_t2_mem_t  [DEC_WIDTH-1:0]                     mem;
  wd_evt_rvt_t                                     evt;

  assign alloc = '0;
  assign tails = '0;

  always_comb begin
    commit              = '0;
    // The port gives the oldest tag after this cycle's commit
    commit.oldest_valid = tail_q != (head_q + (TAG_W + 1)'(commit_v));
    commit.oldest_tag   = rob_tag_t'(oldest + TAG_W'(commit_v));
    recover             = '0;
    recover.valid       = recover_v;
    recover.ckpt_id     = ckpt_id_t'(any_recover_ckpt);
    recover.rob_tag     = rob_tag_t'(recover_tag);
    flush               = '0;
    flush.valid         = flush_v;
    flush.sp            = XLEN'(any_flush_value[0]);
    flush.s0            = XLEN'(any_flush_value[1]);
    flush.gp            = '0;
    flush.tp            = '0;
    ctrl                = '0;
    ctrl.elim_en        = any_elim_en;
  end

  wd_rvt #(
      .TRACK_ALL_GPRS(TRACK_ALL),
      .NUM_CKPT      (CKPTS)
  ) u_rvt (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .core_rvt_dec_fire_d(dec_fire),
      .core_rvt_dec_uop_d (dec_uop),
      .alloc_rvt_alloc_d  (alloc),
      .alloc_rvt_tails_d  (tails),
      .all_rvt_learn      (learn),
      .core_rvt_commit    (commit),
      .core_rvt_recover   (recover),
      .core_rvt_flush     (flush),
      .regs_rvt_ctrl      (ctrl),
      .rvt_all_kill       (kill),
      .rvt_core_elim_t2   (elim),
      .rvt_eau_mem_t2     (mem),
      .rvt_regs_evt       (evt)
  );

  // ==========================================================================
  // Harness state update
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      live_q       <= '0;
      done_q       <= '0;
      wb_q         <= '0;
      elim_q       <= '0;
      ck_busy_q    <= '0;
      ck_written_q <= '0;
      pipe_valid_q <= '0;
      dec_shadow_q <= '0;
      t2_shadow_q  <= '0;
    end else if (flush_v) begin
      head_q       <= tail_q;
      live_q       <= '0;
      ck_busy_q    <= '0;
      ck_written_q <= '0;
      pipe_valid_q <= '0;
      for (int r = 0; r < SHADOW_REGS; r++) begin
        dec_shadow_q[r] <= (r == 0) ? '0 : any_flush_value[r-1];
        t2_shadow_q[r]  <= (r == 0) ? '0 : any_flush_value[r-1];
      end
    end else if (recover_v) begin
      tail_q       <= head_q + age(recover_tag) + (TAG_W + 1)'(1);
      dec_shadow_q <= ck_dec_shadow_q[any_recover_ckpt];
      t2_shadow_q  <= ck_t2_shadow_q[any_recover_ckpt];
      pipe_valid_q <= '0;
      for (int c = 0; c < CKPTS; c++) begin
        if ((c == int'(any_recover_ckpt)) || (age(ck_tag_q[c]) > age(recover_tag))) begin
          ck_busy_q[c]    <= 1'b0;
          ck_written_q[c] <= 1'b0;
        end
      end
    end else begin
      shadow_t shadow;

      // decode
      if (dec_fire) begin
        tail_q       <= tail_q + (TAG_W + 1)'(slot_count);
        dec_shadow_q <= slot_shadow[DEC_WIDTH-1];
        for (int slot = 0; slot < DEC_WIDTH; slot++) begin
          if (slot_valid[slot]) begin
            tag_t tag;
            tag = dec_uop[slot].rob_tag[TAG_W-1:0];
            value_q[tag]   <= slot_value[slot];
            writer_q[tag]  <= slot_writer[slot];
            branch_q[tag]  <= slot_branch[slot];
            ckpt_of_q[tag] <= slot_ckpt[slot];
            done_q[tag]    <= 1'b0;
            elim_q[tag]    <= 1'b0;
            wb_q[tag]      <= 1'b0;
            if (slot_branch[slot]) begin
              ck_busy_q[slot_ckpt[slot]]       <= 1'b1;
              ck_written_q[slot_ckpt[slot]]    <= 1'b0;
              ck_tag_q[slot_ckpt[slot]]        <= tag;
              ck_dec_shadow_q[slot_ckpt[slot]] <= slot_shadow[slot];
            end
          end
        end
      end

      // T2: shadow, elimination seen by the core, checkpoint shadow
      shadow = t2_shadow_q;
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        if (pipe_valid_q[1][slot]) begin
          tag_t tag;
          tag = pipe_tag_q[1][slot];
          if (pipe_writer_q[1][slot]) shadow[pipe_rd_q[1][slot]] = value_q[tag];
          shadow[0] = '0;
          done_q[tag] <= 1'b1;
          elim_q[tag] <= elim[slot].valid;
          if (pipe_branch_q[1][slot]) begin
            ck_t2_shadow_q[pipe_ckpt_q[1][slot]] <= shadow;
            ck_written_q[pipe_ckpt_q[1][slot]]   <= 1'b1;
          end
        end
      end
      t2_shadow_q      <= shadow;

      pipe_valid_q[1]  <= pipe_valid_q[0];
      pipe_rd_q[1]     <= pipe_rd_q[0];
      pipe_writer_q[1] <= pipe_writer_q[0];
      pipe_branch_q[1] <= pipe_branch_q[0];
      pipe_ckpt_q[1]   <= pipe_ckpt_q[0];
      pipe_tag_q[1]    <= pipe_tag_q[0];
      pipe_chain_q[1]  <= pipe_chain_q[0];
      pipe_valid_q[0]  <= dec_fire ? slot_valid : '0;
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        pipe_rd_q[0][slot]     <= any_rd[slot];
        pipe_writer_q[0][slot] <= slot_writer[slot];
        pipe_branch_q[0][slot] <= slot_branch[slot];
        pipe_ckpt_q[0][slot]   <= slot_ckpt[slot];
        pipe_tag_q[0][slot]    <= dec_uop[slot].rob_tag[TAG_W-1:0];
        pipe_chain_q[0][slot]  <= slot_chain[slot];
      end
    end

    // commit, in any cycle but a flush
    if (commit_v) begin
      head_q <= head_q + (TAG_W + 1)'(1);
      if (branch_q[oldest]) begin
        ck_busy_q[ckpt_of_q[oldest]]    <= 1'b0;
        ck_written_q[ckpt_of_q[oldest]] <= 1'b0;
      end
    end

    // writebacks seen, in any cycle
    if (rst_n) begin
      for (int used = 0; used < LEARN_USED; used++) begin
        if (learn_fire[used] && !squashed_now(any_learn_tag[used])) begin
          wb_q[any_learn_tag[used]] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Soundness
  // ==========================================================================

  // A KNOWN register holds the value of the in-order shadow at the point the
  // LVT has reached, and an eliminated result is the uop's own value. Loads
  // and other untrackable uops deliver a free value, so stale load data is
  // covered, and a replay reaches the tracker as a flush.
  always_comb begin
    if (rst_n) begin
      for (int r = 1; r < SHADOW_REGS; r++) begin
        if (u_rvt.lvt_rvt_entry[arch_reg(2'(r))].state == RS_KNOWN) begin
          assert (val_t'(u_rvt.lvt_rvt_entry[arch_reg(2'(r))].raw +
                         u_rvt.lvt_rvt_entry[arch_reg(2'(r))].delta) == t2_shadow_q[r]);
        end
      end
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        if (elim[slot].valid) begin
          assert (val_t'(elim[slot].value) == value_q[elim[slot].rob_tag[TAG_W-1:0]]);
        end
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // An addi that reads the rd of the slot before it is eliminated at T2,
  // which shows that the two-uop task checks a chain inside a group
  if (SLOTS > 1) begin : g_chain_cover
    always_comb begin
      if (rst_n && !flush_v && !recover_v) begin
        cover (pipe_valid_q[1][1] && pipe_chain_q[1][1] && elim[1].valid);
      end
    end
  end

endmodule
