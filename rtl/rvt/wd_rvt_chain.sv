// ============================================================================
// wd_rvt_chain.sv  In-group chain masks and prefix sums
// ============================================================================

module wd_rvt_chain
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit          TRACK_ALL_GPRS = 1'b1,
    parameter int unsigned DECODE_SLOTS   = DEC_WIDTH
) (
    input  wd_rvt_uop_t   [DEC_WIDTH-1:0] t1_group,
    output wd_rvt_chain_t [DEC_WIDTH-1:0] t1_chain
);

  // Slots past DECODE_SLOTS are empty in a reduced build
  wd_rvt_uop_t [DEC_WIDTH-1:0] t1_uop;

  always_comb begin
    t1_uop = '0;
    for (int slot = 0; slot < DECODE_SLOTS; slot++) begin
      t1_uop[slot] = t1_group[slot];
    end
  end

  // ==========================================================================
  // Youngest older producer of each source
  // ==========================================================================

  logic  [DEC_WIDTH-1:0]                has_src;
  logic  [DEC_WIDTH-1:0]                src_searched;
  logic  [DEC_WIDTH-1:0][DEC_WIDTH-1:0] src_match;
  logic  [DEC_WIDTH-1:0]                prod_found;
  slot_t [DEC_WIDTH-1:0]                prod_slot;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      has_src[slot] = t1_uop[slot].valid &&
                      ((t1_uop[slot].kind == KIND_LINK) ||
                       (t1_uop[slot].kind == KIND_LOAD) ||
                       (t1_uop[slot].kind == KIND_STORE) ||
                       ((t1_uop[slot].kind == KIND_ATOMIC) && t1_uop[slot].is_store));
      src_searched[slot] = has_src[slot] && is_tracked(t1_uop[slot].src, TRACK_ALL_GPRS);
      prod_found[slot] = 1'b0;
      prod_slot[slot] = '0;
      for (int older = 0; older < DEC_WIDTH; older++) begin
        src_match[slot][older] = (older < slot) && src_searched[slot] &&
                                 t1_uop[older].valid && t1_uop[older].writes &&
                                 (t1_uop[older].rd == t1_uop[slot].src);
        if (src_match[slot][older]) begin
          prod_found[slot] = 1'b1;
          prod_slot[slot]  = slot_t'(older);
        end
      end
    end
  end

  // ==========================================================================
  // Chain masks and roots
  // ==========================================================================

  // Slots are resolved in order, so a slot copies the finished chain of its
  // producer. The masks are ready before any sum is formed.
  logic         [DEC_WIDTH-1:0][DEC_WIDTH-1:0] chain_mask;
  wd_rvt_root_e [DEC_WIDTH-1:0]                chain_root;
  slot_t        [DEC_WIDTH-1:0]                chain_head;
  logic         [DEC_WIDTH-1:0]                chain_untracked;
  rob_tag_t     [DEC_WIDTH-1:0]                chain_fallback;
  logic         [DEC_WIDTH-1:0]                chain_auipc;
  xlen_t        [DEC_WIDTH-1:0]                chain_pc;
  logic         [DEC_WIDTH-1:0][    IMM_W-1:0] chain_imm;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      chain_mask[slot]      = '0;
      chain_root[slot]      = ROOT_OWN;
      chain_head[slot]      = slot_t'(slot);
      chain_untracked[slot] = 1'b0;
      chain_fallback[slot]  = t1_uop[slot].rob_tag;
      chain_auipc[slot]     = 1'b0;
      chain_pc[slot]        = '0;
      chain_imm[slot]       = '0;

      if (t1_uop[slot].kind == KIND_CONST) begin
        chain_root[slot]  = ROOT_CONST;
        chain_auipc[slot] = t1_uop[slot].auipc;
        chain_pc[slot]    = t1_uop[slot].pc;
        chain_imm[slot]   = t1_uop[slot].imm;
      end else if (has_src[slot]) begin
        chain_mask[slot][slot] = 1'b1;
        if (prod_found[slot]) begin
          for (int older = 0; older < slot; older++) begin
            if (prod_slot[slot] == slot_t'(older)) begin
              if (t1_uop[older].kind == KIND_LINK) begin
                chain_mask[slot]       = chain_mask[older];
                chain_mask[slot][slot] = 1'b1;
                chain_root[slot]       = chain_root[older];
                chain_head[slot]       = chain_head[older];
                chain_untracked[slot]  = chain_untracked[older];
                chain_fallback[slot]   = chain_fallback[older];
                chain_auipc[slot]      = chain_auipc[older];
                chain_pc[slot]         = chain_pc[older];
                chain_imm[slot]        = chain_imm[older];
              end else if (t1_uop[older].kind == KIND_CONST) begin
                chain_root[slot]  = ROOT_CONST;
                chain_auipc[slot] = t1_uop[older].auipc;
                chain_pc[slot]    = t1_uop[older].pc;
                chain_imm[slot]   = t1_uop[older].imm;
              end else begin
                chain_root[slot]     = ROOT_OWN;
                chain_fallback[slot] = t1_uop[older].rob_tag;
              end
            end
          end
        end else if (t1_uop[slot].src == '0) begin
          chain_root[slot] = ROOT_CONST;
        end else begin
          chain_root[slot]      = ROOT_REG;
          chain_untracked[slot] = !is_tracked(t1_uop[slot].src, TRACK_ALL_GPRS);
        end
      end
    end
  end

  // ==========================================================================
  // Prefix sums and version steps
  // ==========================================================================

  prefix_t [DEC_WIDTH-1:0] link_imm;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      link_imm[slot] = t1_uop[slot].link_imm;
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      logic [DEC_WIDTH-1:0] tail_mask;
      logic [VER_INC_W-1:0] ver_step;
      tail_mask                   = chain_mask[slot];
      tail_mask[chain_head[slot]] = 1'b0;

      t1_chain[slot].root         = chain_root[slot];
      t1_chain[slot].head         = chain_head[slot];
      t1_chain[slot].untracked    = chain_untracked[slot];
      t1_chain[slot].fallback_tag = chain_fallback[slot];
      t1_chain[slot].const_auipc  = chain_auipc[slot];
      t1_chain[slot].const_pc     = chain_pc[slot];
      t1_chain[slot].const_imm    = chain_imm[slot];
      t1_chain[slot].sum_full     = csa_sum4(link_imm, chain_mask[slot]);
      t1_chain[slot].sum_tail     = csa_sum4(link_imm, tail_mask);

      // Each write to a register advances its version by one
      ver_step                    = VER_INC_W'(1);
      for (int older = 0; older < DEC_WIDTH; older++) begin
        if ((older < slot) && t1_uop[older].valid && t1_uop[older].writes &&
            (t1_uop[older].rd == t1_uop[slot].rd)) begin
          ver_step = ver_step + VER_INC_W'(1);
        end
      end
      t1_chain[slot].ver_inc = ver_step;
    end
  end

endmodule
