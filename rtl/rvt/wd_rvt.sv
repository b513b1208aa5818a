// ============================================================================
// wd_rvt.sv  Register value tracker
// ============================================================================

module wd_rvt
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit          TRACK_ALL_GPRS = 1'b1,
    parameter int unsigned NUM_CKPT       = NUM_CKPTS,
    parameter int unsigned DECODE_SLOTS   = DEC_WIDTH,
    parameter int unsigned LEARN_PORTS    = NUM_LEARN
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode group
    input logic                           core_rvt_dec_fire_d,
    input wd_dec_uop_t [DECODE_SLOTS-1:0] core_rvt_dec_uop_d,
    input wd_alloc_t   [DECODE_SLOTS-1:0] alloc_rvt_alloc_d,
    input wd_tails_t   [DECODE_SLOTS-1:0] alloc_rvt_tails_d,

    // Learning, commit and kill sources
    input wd_learn_t   [LEARN_PORTS-1:0] all_rvt_learn,
    // Only the oldest tag is used, to age learns against a recovering branch
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_commit_t                    core_rvt_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input wd_recover_t                   core_rvt_recover,
    input wd_flush_t                     core_rvt_flush,
    // early_en belongs to the early address unit
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_ctrl_t                      regs_rvt_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Results
    output wd_kill_t                       rvt_all_kill,
    output lq_ptr_t     [    NUM_CKPT-1:0] rvt_lq_ckpt_tails_next,
    output sq_ptr_t     [    NUM_CKPT-1:0] rvt_sq_ckpt_tails_next,
    output wd_elim_t    [DECODE_SLOTS-1:0] rvt_core_elim_t2,
    output wd_t2_mem_t  [DECODE_SLOTS-1:0] rvt_eau_mem_t2,
    output wd_evt_rvt_t                    rvt_regs_evt
);

  // ==========================================================================
  // Port counts
  // ==========================================================================

  // A layout build may narrow the decode group and the learn ports. Slots
  // past DECODE_SLOTS are held empty and learns are matched on the first
  // LEARN_PORTS ports only, so the tables and chains keep their full-size
  // code and lose the dead logic in synthesis.
  if (DECODE_SLOTS < 1 || DECODE_SLOTS > DEC_WIDTH) begin : g_slots_check
    $error("wd_rvt: DECODE_SLOTS must be from 1 to %0d", DEC_WIDTH);
  end

  if (LEARN_PORTS < 1 || LEARN_PORTS > NUM_LEARN) begin : g_learn_check
    $error("wd_rvt: LEARN_PORTS must be from 1 to %0d", NUM_LEARN);
  end

  // ==========================================================================
  // Kill
  // ==========================================================================

  logic         flush_valid;
  logic         recover_valid;
  logic         kill;
  wd_ckpt_row_t ckpt_rvt_rd_row;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         ckpt_rvt_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush_valid          = core_rvt_flush.valid;
  assign recover_valid        = core_rvt_recover.valid && !core_rvt_flush.valid;
  assign kill                 = flush_valid || recover_valid;

  assign rvt_all_kill.recover = recover_valid;
  assign rvt_all_kill.flush   = flush_valid;
  assign rvt_all_kill.rob_tag = core_rvt_recover.rob_tag;
  assign rvt_all_kill.tails   = ckpt_rvt_rd_row.tails;

  // A learn from a uop younger than the recovering branch is dropped
  function automatic logic learn_squashed(rob_tag_t tag, rob_tag_t oldest);
    return flush_valid || (recover_valid && is_younger(tag, core_rvt_recover.rob_tag, oldest));
  endfunction

  // ==========================================================================
  // Learn ports
  // ==========================================================================

  // Learns are aged against the oldest tag at the start of their cycle. The
  // commit port gives the oldest tag after this cycle's commits, and a uop
  // that writes back and commits at once would otherwise look younger than
  // every branch and lose its learn in a recovery cycle.
  rob_tag_t oldest_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_start_q <= '0;
    end else if (core_rvt_commit.oldest_valid) begin
      oldest_start_q <= core_rvt_commit.oldest_tag;
    end
  end

  // A learn is aged once, against a recovery in the cycle it arrives. One
  // squashed by a recovery in the cycle it is applied is still applied,
  // which keeps the recovery inputs off every learn path. Its tag is younger
  // than the branch and unique in flight, so only state that the recovery
  // drops can wait on it: T1 and T2, LVT registers written since the
  // checkpoint, and the rows of younger branches. The rows of older
  // branches and registers not written since wait on older tags.
  logic          [LEARN_PORTS-1:0] learn_valid_q;
  rob_tag_t      [LEARN_PORTS-1:0] learn_tag_q;
  xlen_t         [LEARN_PORTS-1:0] learn_value_q;
  wd_rvt_learn_t [  NUM_LEARN-1:0] learn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_valid_q <= '0;
    end else begin
      for (int port = 0; port < LEARN_PORTS; port++) begin
        learn_valid_q[port] <= all_rvt_learn[port].valid && (all_rvt_learn[port].rd != '0) &&
                               !learn_squashed(all_rvt_learn[port].rob_tag, oldest_start_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < LEARN_PORTS; port++) begin
      if (all_rvt_learn[port].valid) begin
        learn_tag_q[port]   <= all_rvt_learn[port].rob_tag;
        learn_value_q[port] <= all_rvt_learn[port].value;
      end
    end
  end

  always_comb begin
    learn = '0;
    for (int port = 0; port < LEARN_PORTS; port++) begin
      learn[port].valid   = learn_valid_q[port];
      learn[port].rob_tag = learn_tag_q[port];
      learn[port].value   = learn_value_q[port];
    end
  end

  // ==========================================================================
  // Decode classification
  // ==========================================================================

  // Atomic and ordering fields and the allocation valid bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wd_rvt_uop_t classify(wd_dec_uop_t uop, wd_alloc_t alloc, wd_tails_t tails);
    /* verilator lint_on UNUSEDSIGNAL */
    wd_rvt_uop_t result;
    logic        gpr_write;
    result              = '0;
    result.valid        = uop.valid;
    result.kind         = KIND_NONE;
    result.rd           = uop.rd;
    result.src          = uop.rs1;
    result.imm          = uop.imm;
    result.pc           = uop.pc;
    result.rob_tag      = uop.rob_tag;
    result.branch       = uop.branch;
    result.ckpt_id      = uop.ckpt_id;
    result.size         = uop.size;
    result.mem_unsigned = uop.mem_unsigned;
    result.fp           = uop.fp;
    result.lq_idx       = alloc.lq_idx;
    result.sq_idx       = alloc.sq_idx;
    result.tails        = tails;
    if (uop.valid) begin
      case (uop.op)
        OP_ADDI: begin
          result.kind     = KIND_LINK;
          result.link_imm = sext_imm12(uop.imm);
        end
        OP_LUI: begin
          result.kind = KIND_CONST;
        end
        OP_AUIPC: begin
          result.kind  = KIND_CONST;
          result.auipc = 1'b1;
        end
        OP_ADD, OP_OR: begin
          if (uop.rs2 == '0) begin
            result.kind = KIND_LINK;
          end else if (uop.rs1 == '0) begin
            result.kind = KIND_LINK;
            result.src  = uop.rs2;
          end else begin
            result.kind = KIND_OTHER;
          end
        end
        OP_XOR, OP_SUB: begin
          result.kind = (uop.rs2 == '0) ? KIND_LINK : KIND_OTHER;
        end
        OP_AND: begin
          if ((uop.rs1 == '0) || (uop.rs2 == '0)) begin
            result.kind = KIND_CONST;
            result.imm  = '0;
          end else begin
            result.kind = KIND_OTHER;
          end
        end
        OP_LOAD: begin
          result.kind     = KIND_LOAD;
          result.is_load  = 1'b1;
          result.link_imm = sext_imm12(uop.imm);
        end
        OP_STORE: begin
          result.kind     = KIND_STORE;
          result.is_store = 1'b1;
          result.link_imm = sext_imm12(uop.imm);
        end
        OP_AMO: begin
          result.kind     = KIND_ATOMIC;
          result.is_load  = 1'b1;
          result.is_store = 1'b1;
        end
        OP_LR: begin
          result.kind    = KIND_ATOMIC;
          result.is_load = 1'b1;
        end
        OP_SC: begin
          result.kind     = KIND_ATOMIC;
          result.is_store = 1'b1;
        end
        OP_OTHER, OP_TLBSYS: begin
          result.kind = KIND_OTHER;
        end
        default: begin
          result.kind = KIND_NONE;
        end
      endcase
    end

    // An FP load writes an FP register
    gpr_write = (uop.rd != '0) && (result.kind != KIND_NONE) && (result.kind != KIND_STORE) &&
                !((result.kind == KIND_LOAD) && uop.fp);
    result.writes = gpr_write && is_tracked(uop.rd, TRACK_ALL_GPRS);
    return result;
  endfunction

  // ==========================================================================
  // D to T1
  // ==========================================================================

  logic                           t1_valid_q;
  wd_rvt_uop_t [DECODE_SLOTS-1:0] t1_uop_q;
  wd_rvt_uop_t [   DEC_WIDTH-1:0] t1_uop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= core_rvt_dec_fire_d && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_rvt_dec_fire_d) begin
      for (int slot = 0; slot < DECODE_SLOTS; slot++) begin
        t1_uop_q[slot] <=
            classify(core_rvt_dec_uop_d[slot], alloc_rvt_alloc_d[slot], alloc_rvt_tails_d[slot]);
      end
    end
  end

  always_comb begin
    t1_uop = '0;
    for (int slot = 0; slot < DECODE_SLOTS; slot++) begin
      t1_uop[slot]       = t1_uop_q[slot];
      t1_uop[slot].valid = t1_uop_q[slot].valid && t1_valid_q;
    end
  end

  // ==========================================================================
  // T1 chains, LVT read and bypass
  // ==========================================================================

  wd_rvt_chain_t [DEC_WIDTH-1:0] t1_chain;

  wd_rvt_chain #(
      .TRACK_ALL_GPRS(TRACK_ALL_GPRS),
      .DECODE_SLOTS  (DECODE_SLOTS)
  ) u_chain (
      .t1_group(t1_uop),
      .t1_chain(t1_chain)
  );

  logic                          t2_valid_q;
  wd_rvt_uop_t   [DEC_WIDTH-1:0] t2_uop_q;
  wd_rvt_uop_t   [DEC_WIDTH-1:0] t2_uop;
  wd_rvt_entry_t [DEC_WIDTH-1:0] t2_result;
  ver_t          [DEC_WIDTH-1:0] t2_ver_q;
  // Untracked registers are read as constants, not from the table
  /* verilator lint_off UNUSEDSIGNAL */
  wd_rvt_entry_t [ NUM_GPRS-1:0] lvt_rvt_entry;
  ver_t          [ NUM_GPRS-1:0] lvt_rvt_ver;
  /* verilator lint_on UNUSEDSIGNAL */
  wd_rvt_entry_t [ NUM_GPRS-1:0] lvt_entry;
  ver_t          [ NUM_GPRS-1:0] lvt_ver;

  // The table drives the same constants, but synthesis keeps it as a module
  // of its own and would keep the selects of untracked registers here.
  always_comb begin
    for (int reg_idx = 0; reg_idx < NUM_GPRS; reg_idx++) begin
      lvt_entry[reg_idx] = lvt_rvt_entry[reg_idx];
      lvt_ver[reg_idx]   = lvt_rvt_ver[reg_idx];
      if ((reg_idx != 0) && !is_tracked(gpr_t'(reg_idx), TRACK_ALL_GPRS)) begin
        lvt_entry[reg_idx] = UNTRACKED_ENTRY;
        lvt_ver[reg_idx]   = '0;
      end
    end
  end

  // Newest state of a register for the group in T1: the group in T2 writes
  // the LVT at the end of this cycle, so its results are bypassed here. A T2
  // result waits only on a tag that is not on a learn port this cycle (the
  // T2 root already took that learn, and no uop in T2 has written back), so
  // learns are applied to the LVT side alone, ahead of the bypass.
  function automatic wd_rvt_entry_t t1_read_entry(gpr_t reg_idx);
    wd_rvt_entry_t result;
    result = apply_learn(lvt_entry[reg_idx], learn, LEARN_PORTS);
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (t2_uop[slot].valid && t2_uop[slot].writes && (t2_uop[slot].rd == reg_idx)) begin
        result = t2_result[slot];
      end
    end
    return result;
  endfunction

  function automatic ver_t t1_read_ver(gpr_t reg_idx);
    ver_t result;
    result = lvt_ver[reg_idx];
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (t2_uop[slot].valid && t2_uop[slot].writes && (t2_uop[slot].rd == reg_idx)) begin
        result = t2_ver_q[slot];
      end
    end
    return result;
  endfunction

  wd_rvt_entry_t [DEC_WIDTH-1:0] t1_port;
  ver_t          [DEC_WIDTH-1:0] t1_ver;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      t1_port[slot] = t1_read_entry(t1_uop[slot].src);
      t1_ver[slot]  = t1_read_ver(t1_uop[slot].rd) + ver_t'(t1_chain[slot].ver_inc);
    end
  end

  // ==========================================================================
  // T1 to T2
  // ==========================================================================

  wd_rvt_chain_t [DEC_WIDTH-1:0] t2_chain_q;
  wd_rvt_entry_t [DEC_WIDTH-1:0] t2_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_uop_q   <= t1_uop;
      t2_chain_q <= t1_chain;
      t2_port_q  <= t1_port;
      t2_ver_q   <= t1_ver;
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      t2_uop[slot]       = t2_uop_q[slot];
      t2_uop[slot].valid = t2_uop_q[slot].valid && t2_valid_q;
    end
  end

  // ==========================================================================
  // T2 adds
  // ==========================================================================

  logic    [DEC_WIDTH-1:0] t2_elim_ok;
  logic    [DEC_WIDTH-1:0] t2_addr_known;
  wd_res_e [DEC_WIDTH-1:0] t2_res_cause;
  xlen_t   [DEC_WIDTH-1:0] t2_sum;

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_slot
    wd_rvt_slot #(
        .SLOT       (slot),
        .LEARN_PORTS(LEARN_PORTS)
    ) u_slot (
        .t2_uop       (t2_uop[slot]),
        .t2_chain     (t2_chain_q[slot]),
        .t2_port      (t2_port_q),
        .t2_learn     (learn),
        .t2_result    (t2_result[slot]),
        .t2_elim_ok   (t2_elim_ok[slot]),
        .t2_addr_known(t2_addr_known[slot]),
        .t2_res_cause (t2_res_cause[slot]),
        .t2_sum       (t2_sum[slot])
    );
  end

  // ==========================================================================
  // T2 group write
  // ==========================================================================

  // For every register, the youngest writer among slots 0..k
  logic  [DEC_WIDTH-1:0][NUM_GPRS-1:0] upto_we;
  slot_t [DEC_WIDTH-1:0][NUM_GPRS-1:0] upto_slot;

  always_comb begin
    for (int reg_idx = 0; reg_idx < NUM_GPRS; reg_idx++) begin
      logic  seen;
      slot_t last;
      seen = 1'b0;
      last = '0;
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        if (t2_uop[slot].valid && t2_uop[slot].writes && (t2_uop[slot].rd == gpr_t'(reg_idx))) begin
          seen = 1'b1;
          last = slot_t'(slot);
        end
        upto_we[slot][reg_idx]   = seen;
        upto_slot[slot][reg_idx] = last;
      end
    end
  end

  logic          [NUM_GPRS-1:0] lvt_we_t2;
  wd_rvt_entry_t [NUM_GPRS-1:0] lvt_entry_t2;
  ver_t          [NUM_GPRS-1:0] lvt_ver_t2;

  always_comb begin
    lvt_we_t2    = '0;
    lvt_entry_t2 = '0;
    lvt_ver_t2   = '0;
    for (int reg_idx = 0; reg_idx < NUM_GPRS; reg_idx++) begin
      if (is_tracked(gpr_t'(reg_idx), TRACK_ALL_GPRS)) begin
        lvt_we_t2[reg_idx]    = upto_we[DEC_WIDTH-1][reg_idx];
        lvt_entry_t2[reg_idx] = t2_result[upto_slot[DEC_WIDTH-1][reg_idx]];
        lvt_ver_t2[reg_idx]   = t2_ver_q[upto_slot[DEC_WIDTH-1][reg_idx]];
      end
    end
  end

  wd_rvt_lvt #(
      .TRACK_ALL_GPRS(TRACK_ALL_GPRS),
      .LEARN_PORTS   (LEARN_PORTS)
  ) u_lvt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_lvt_flush  (core_rvt_flush),
      .rvt_lvt_recover (recover_valid),
      .ckpt_lvt_row    (ckpt_rvt_rd_row),
      .rvt_lvt_learn   (learn),
      .rvt_lvt_we_t2   (lvt_we_t2),
      .rvt_lvt_entry_t2(lvt_entry_t2),
      .rvt_lvt_ver_t2  (lvt_ver_t2),
      .lvt_rvt_entry   (lvt_rvt_entry),
      .lvt_rvt_ver     (lvt_rvt_ver)
  );

  // ==========================================================================
  // Checkpoint rows
  // ==========================================================================

  logic         [DEC_WIDTH-1:0] ckpt_wr_valid;
  ckpt_id_t     [DEC_WIDTH-1:0] ckpt_wr_id;
  wd_ckpt_row_t [DEC_WIDTH-1:0] ckpt_wr_row;

  // A branch in slot k saves the state after slots 0..k. Learns of this
  // cycle are applied to the saved bases as they are to the LVT.
  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      ckpt_wr_valid[slot] = t2_uop[slot].valid && t2_uop[slot].branch && !kill;
      ckpt_wr_id[slot]    = t2_uop[slot].ckpt_id;
      ckpt_wr_row[slot]   = '0;
      for (int reg_idx = 0; reg_idx < NUM_GPRS; reg_idx++) begin
        if (is_tracked(gpr_t'(reg_idx), TRACK_ALL_GPRS)) begin
          ckpt_wr_row[slot].ver[reg_idx] = upto_we[slot][reg_idx] ?
              t2_ver_q[upto_slot[slot][reg_idx]] : lvt_ver[reg_idx];
        end
      end
      for (int base_idx = 0; base_idx < NUM_BASES; base_idx++) begin
        gpr_t          base;
        wd_rvt_entry_t entry;
        base = base_reg(base_idx);
        entry = upto_we[slot][base] ? t2_result[upto_slot[slot][base]] :
            apply_learn(lvt_entry[base], learn, LEARN_PORTS);
        if (is_tracked(base, TRACK_ALL_GPRS)) begin
          ckpt_wr_row[slot].base[base_idx] = entry;
        end
      end
      ckpt_wr_row[slot].tails = t2_uop[slot].tails;
    end
  end

  wd_ckpt #(
      .TRACK_ALL_GPRS(TRACK_ALL_GPRS),
      .NUM_CKPT      (NUM_CKPT),
      .DECODE_SLOTS  (DECODE_SLOTS),
      .LEARN_PORTS   (LEARN_PORTS)
  ) u_ckpt (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rvt_ckpt_wr_valid_t2  (ckpt_wr_valid),
      .rvt_ckpt_wr_id_t2     (ckpt_wr_id),
      .rvt_ckpt_wr_row_t2    (ckpt_wr_row),
      .rvt_ckpt_learn        (learn),
      .rvt_ckpt_flush        (flush_valid),
      .rvt_ckpt_rd_id        (core_rvt_recover.ckpt_id),
      .ckpt_rvt_rd_row       (ckpt_rvt_rd_row),
      .ckpt_rvt_rd_valid     (ckpt_rvt_rd_valid),
      .ckpt_rvt_lq_tails_next(rvt_lq_ckpt_tails_next),
      .ckpt_rvt_sq_tails_next(rvt_sq_ckpt_tails_next)
  );

  // ==========================================================================
  // Elimination
  // ==========================================================================

  always_comb begin
    for (int slot = 0; slot < DECODE_SLOTS; slot++) begin
      rvt_core_elim_t2[slot].valid   = t2_elim_ok[slot] && regs_rvt_ctrl.elim_en && !kill;
      rvt_core_elim_t2[slot].rob_tag = t2_uop[slot].rob_tag;
      rvt_core_elim_t2[slot].rd      = t2_uop[slot].rd;
      rvt_core_elim_t2[slot].value   = t2_sum[slot];
    end
  end

  // ==========================================================================
  // Memory uops to the early address unit
  // ==========================================================================

  logic [DEC_WIDTH-1:0] mem_valid_t2;
  wd_t2_mem_t [DEC_WIDTH-1:0] mem_t2;
  logic [DEC_WIDTH-1:0] mem_valid_q;
  wd_t2_mem_t [DEC_WIDTH-1:0] mem_q;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      mem_valid_t2[slot]        = t2_uop[slot].valid && !kill &&
                                  (t2_uop[slot].is_load || t2_uop[slot].is_store);
      mem_t2[slot].valid = 1'b1;
      mem_t2[slot].is_load = t2_uop[slot].is_load;
      mem_t2[slot].is_store = t2_uop[slot].is_store;
      mem_t2[slot].addr_known = t2_addr_known[slot];
      mem_t2[slot].res_cause = t2_res_cause[slot];
      mem_t2[slot].vaddr = t2_sum[slot];
      mem_t2[slot].base = t2_uop[slot].src;
      mem_t2[slot].stack_base = (t2_uop[slot].src == REG_SP) || (t2_uop[slot].src == REG_S0);
      mem_t2[slot].size = t2_uop[slot].size;
      mem_t2[slot].mem_unsigned = t2_uop[slot].mem_unsigned;
      mem_t2[slot].fp = t2_uop[slot].fp;
      mem_t2[slot].rd = t2_uop[slot].rd;
      mem_t2[slot].rob_tag = t2_uop[slot].rob_tag;
      mem_t2[slot].lq_idx = t2_uop[slot].lq_idx;
      mem_t2[slot].sq_idx = t2_uop[slot].sq_idx;
      mem_t2[slot].fed_ptr = t2_uop[slot].tails.fed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= '0;
    end else begin
      mem_valid_q <= mem_valid_t2;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (mem_valid_t2[slot]) begin
        mem_q[slot] <= mem_t2[slot];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < DECODE_SLOTS; slot++) begin
      rvt_eau_mem_t2[slot]       = mem_q[slot];
      rvt_eau_mem_t2[slot].valid = mem_valid_q[slot];
    end
  end

  // ==========================================================================
  // Load events
  // ==========================================================================

  wd_evt_rvt_t evt_t2;

  always_comb begin
    evt_t2 = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (mem_valid_t2[slot] && (t2_uop[slot].kind == KIND_LOAD)) begin
        evt_t2.ld_all = evt_t2.ld_all + evt_cnt_t'(1);
        case (t2_res_cause[slot])
          RES_EARLY:     evt_t2.ld_all_early = evt_t2.ld_all_early + evt_cnt_t'(1);
          RES_UNKNOWN:   evt_t2.ld_all_unknown = evt_t2.ld_all_unknown + evt_cnt_t'(1);
          RES_PENDING:   evt_t2.ld_all_pending = evt_t2.ld_all_pending + evt_cnt_t'(1);
          RES_UNTRACKED: evt_t2.ld_all_untracked = evt_t2.ld_all_untracked + evt_cnt_t'(1);
          default: begin
          end
        endcase
        if (t2_uop[slot].src == REG_SP) begin
          evt_t2.ld_sp = evt_t2.ld_sp + evt_cnt_t'(1);
          case (t2_res_cause[slot])
            RES_EARLY:   evt_t2.ld_sp_early = evt_t2.ld_sp_early + evt_cnt_t'(1);
            RES_UNKNOWN: evt_t2.ld_sp_unknown = evt_t2.ld_sp_unknown + evt_cnt_t'(1);
            RES_PENDING: evt_t2.ld_sp_pending = evt_t2.ld_sp_pending + evt_cnt_t'(1);
            default: begin
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvt_regs_evt <= '0;
    end else begin
      rvt_regs_evt <= evt_t2;
    end
  end

endmodule
