// ============================================================================
// wd_rvt_env.sv  Tracker testbench model, driver and tests
// ============================================================================

package wd_rvt_env_pkg;

  import wd_pkg::*;
  import wd_rvt_pkg::*;

  class wd_rvt_env;

    virtual wd_rvt_tb_if vif;
    bit                  track_all;

    localparam int WATCHDOG = 20000;

    function new(virtual wd_rvt_tb_if vif_in, bit track_all_in);
      vif       = vif_in;
      track_all = track_all_in;
    endfunction

    // ==========================================================================
    // Uop records
    // ==========================================================================

    typedef logic [63:0] u64;
    typedef u64 rf_t[32];

    typedef struct packed {
      wd_dec_uop_t u;
      wd_tails_t   tails;
      lq_idx_t     lq_idx;
      sq_idx_t     sq_idx;
      logic [63:0] value;
      logic [63:0] addr;
      logic        gpr_write;
      logic        squashed;
      logic        committed;
      logic        t2_done;
      logic        elim;
      logic        needs_wb;
      logic        wb_done;
      logic        resolved;
      logic        mispredict;
      logic        mem_seen;
      logic        mem_known;
      logic [63:0] mem_vaddr;
      wd_res_e     mem_cause;
      logic [31:0] elim_cycle;
      logic [31:0] wb_cycle;
      logic [31:0] resolve_cycle;
      logic [31:0] dec_cycle;
    } rec_t;

    rec_t      rec[int];
    rf_t       snap[int];
    int        next_seq;
    int        tag_next;
    int        cycle;
    int        errors;
    int        test_errors;
    string     running;
    int        stat_elim;
    int        stat_early;
    int        stat_pending;
    int        stat_recover;
    int        stat_flush;
    int        stat_learn;
    int        stat_inject;
    bit        directed;

    // Generator state: decode-point shadow, committed state, queue tails
    rf_t       gen_rf;
    rf_t       arch_rf;
    wd_tails_t gen_tails;
    int        inflight     [        $];
    bit        ckpt_busy    [NUM_CKPTS];

    function bit tracked(int r);
      return (r != 0) && (track_all || (r == 2) || (r == 8));
    endfunction

    function u64 sx12(logic [31:0] imm);
      return {{52{imm[11]}}, imm[11:0]};
    endfunction

    function u64 sx32(logic [31:0] imm);
      return {{32{imm[31]}}, imm};
    endfunction

    task fail(string msg);
      $display("ERROR cycle %0d: %s", cycle, msg);
      errors++;
      test_errors++;
    endtask

    // ==========================================================================
    // Reference model
    // ==========================================================================

    // Written from the tracker rules, one uop at a time, with full 64-bit
    // values and unbounded write counters.
    localparam int M_UNKNOWN = 0;
    localparam int M_PENDING = 1;
    localparam int M_KNOWN = 2;

    localparam int K_NONE = 0;
    localparam int K_LINK = 1;
    localparam int K_CONST = 2;
    localparam int K_LOAD = 3;
    localparam int K_STORE = 4;
    localparam int K_ATOMIC = 5;
    localparam int K_OTHER = 6;

    int        m_st    [       32];
    u64        m_val   [       32];
    int        m_tag   [       32];
    u64        m_delta [       32];
    int        m_ver   [       32];
    rf_t       m_truth;

    bit        mc_valid[NUM_CKPTS];
    int        mc_ver  [NUM_CKPTS] [32];
    int        mc_st   [NUM_CKPTS] [32];
    u64        mc_val  [NUM_CKPTS] [32];
    int        mc_tag  [NUM_CKPTS] [32];
    u64        mc_delta[NUM_CKPTS] [32];
    rf_t       mc_truth[NUM_CKPTS];
    wd_tails_t mc_tails[NUM_CKPTS];

    int        m_t1    [        4];
    bit        m_t1_v;
    int        m_t2    [        4];
    bit        m_t2_v;

    typedef struct {
      int seq;
      int tag;
      u64 value;
    } mlearn_t;

    mlearn_t     m_learn_q     [$];

    // Expected outputs
    bit          x_elim_v      [4];
    wd_elim_t    x_elim        [4];
    bit          x_mem_v       [4];
    wd_t2_mem_t  x_mem         [4];
    int          x_mem_seq     [4];
    wd_evt_rvt_t x_evt;
    bit          x_mem_next_v  [4];
    wd_t2_mem_t  x_mem_next    [4];
    int          x_mem_next_seq[4];
    wd_evt_rvt_t x_evt_next;

    function bit is_base(int r);
      return (r == 2) || (r == 3) || (r == 4) || (r == 8);
    endfunction

    function int classify(wd_dec_uop_t u, output int src, output u64 imm, output u64 cval);
      src  = int'(u.rs1);
      imm  = '0;
      cval = '0;
      if (!u.valid) return K_NONE;
      case (u.op)
        OP_ADDI: begin
          imm = sx12(u.imm);
          return K_LINK;
        end
        OP_LUI: begin
          cval = sx32(u.imm);
          return K_CONST;
        end
        OP_AUIPC: begin
          cval = u.pc + sx32(u.imm);
          return K_CONST;
        end
        OP_ADD, OP_OR: begin
          if (u.rs2 == 0) return K_LINK;
          if (u.rs1 == 0) begin
            src = int'(u.rs2);
            return K_LINK;
          end
          return K_OTHER;
        end
        OP_XOR, OP_SUB: return (u.rs2 == 0) ? K_LINK : K_OTHER;
        OP_AND: return ((u.rs1 == 0) || (u.rs2 == 0)) ? K_CONST : K_OTHER;
        OP_LOAD: begin
          imm = sx12(u.imm);
          return K_LOAD;
        end
        OP_STORE: begin
          imm = sx12(u.imm);
          return K_STORE;
        end
        OP_AMO, OP_LR, OP_SC: return K_ATOMIC;
        OP_OTHER, OP_TLBSYS: return K_OTHER;
        default: return K_NONE;
      endcase
    endfunction

    function bit gpr_writer(wd_dec_uop_t u);
      int src;
      u64 imm;
      u64 cval;
      int kind;
      kind = classify(u, src, imm, cval);
      return u.valid && (u.rd != 0) && (kind != K_NONE) && (kind != K_STORE) &&
             !((kind == K_LOAD) && u.fp);
    endfunction

    task m_reset();
      for (int r = 0; r < 32; r++) begin
        m_st[r]    = (r == 0) ? M_KNOWN : M_UNKNOWN;
        m_val[r]   = '0;
        m_tag[r]   = 0;
        m_delta[r] = '0;
        m_ver[r]   = 0;
        m_truth[r] = '0;
      end
      for (int c = 0; c < NUM_CKPTS; c++) mc_valid[c] = 1'b0;
      m_t1_v = 1'b0;
      m_t2_v = 1'b0;
      m_learn_q.delete();
      for (int s = 0; s < 4; s++) begin
        x_mem_next_v[s] = 1'b0;
        x_mem_v[s]      = 1'b0;
      end
      x_evt_next = '0;
      x_evt      = '0;
    endtask

    // Producer t with value v: every PENDING(t, d) becomes KNOWN v + d
    task m_learn_all(mlearn_t learns[$]);
      foreach (learns[i]) begin
        for (int r = 1; r < 32; r++) begin
          if (tracked(r) && (m_st[r] == M_PENDING) && (m_tag[r] == learns[i].tag)) begin
            m_st[r]  = M_KNOWN;
            m_val[r] = learns[i].value + m_delta[r];
          end
        end
        for (int c = 0; c < NUM_CKPTS; c++) begin
          for (int r = 1; r < 32; r++) begin
            if (mc_valid[c] && is_base(
                    r
                ) && (mc_st[c][r] == M_PENDING) && (mc_tag[c][r] == learns[i].tag)) begin
              mc_st[c][r]  = M_KNOWN;
              mc_val[c][r] = learns[i].value + mc_delta[c][r];
            end
          end
        end
      end
    endtask

    // One uop at T2
    task m_uop(int seq, int slot, bit elim_en);
      wd_dec_uop_t u;
      int kind;
      int src;
      u64 imm;
      u64 cval;
      int r_st;
      u64 r_val;
      int r_tag;
      u64 r_delta;
      int b_st;
      u64 b_val;
      int rd;
      u = rec[seq].u;
      kind = classify(u, src, imm, cval);
      rd = int'(u.rd);

      // source state
      if (src == 0) begin
        b_st  = M_KNOWN;
        b_val = '0;
      end else if (!tracked(src)) begin
        b_st = M_UNKNOWN;
      end else begin
        b_st  = m_st[src];
        b_val = m_val[src];
      end

      // rd result
      r_st    = M_PENDING;
      r_tag   = int'(u.rob_tag);
      r_delta = '0;
      r_val   = '0;
      if (kind == K_LINK) begin
        if (b_st == M_KNOWN) begin
          r_st  = M_KNOWN;
          r_val = b_val + imm;
        end else if (b_st == M_PENDING) begin
          r_tag   = m_tag[src];
          r_delta = m_delta[src] + imm;
        end
      end else if (kind == K_CONST) begin
        r_st  = M_KNOWN;
        r_val = cval;
      end

      x_elim_v[slot] = elim_en && ((kind == K_LINK) || (kind == K_CONST)) && (r_st == M_KNOWN) &&
                       gpr_writer(u) && tracked(rd);
      x_elim[slot].valid = x_elim_v[slot];
      x_elim[slot].rob_tag = u.rob_tag;
      x_elim[slot].rd = u.rd;
      x_elim[slot].value = r_val;

      // memory uop
      if ((kind == K_LOAD) || (kind == K_STORE) || (kind == K_ATOMIC)) begin
        x_mem_next_v[slot]            = 1'b1;
        x_mem_next_seq[slot]          = seq;
        x_mem_next[slot]              = '0;
        x_mem_next[slot].valid        = 1'b1;
        x_mem_next[slot].is_load      = (u.op == OP_LOAD) || (u.op == OP_LR) || (u.op == OP_AMO);
        x_mem_next[slot].is_store     = (u.op == OP_STORE) || (u.op == OP_SC) || (u.op == OP_AMO);
        x_mem_next[slot].base         = u.rs1;
        x_mem_next[slot].stack_base   = (u.rs1 == 2) || (u.rs1 == 8);
        x_mem_next[slot].size         = u.size;
        x_mem_next[slot].mem_unsigned = u.mem_unsigned;
        x_mem_next[slot].fp           = u.fp;
        x_mem_next[slot].rd           = u.rd;
        x_mem_next[slot].rob_tag      = u.rob_tag;
        x_mem_next[slot].lq_idx       = rec[seq].lq_idx;
        x_mem_next[slot].sq_idx       = rec[seq].sq_idx;
        x_mem_next[slot].fed_ptr      = rec[seq].tails.fed;
        if (kind == K_ATOMIC) begin
          // AMO and SC addresses are formed like a store's, with no offset
          x_mem_next[slot].res_cause = RES_INELIGIBLE;
          if ((u.op != OP_LR) && ((src == 0) || tracked(src)) && (b_st == M_KNOWN)) begin
            x_mem_next[slot].addr_known = 1'b1;
            x_mem_next[slot].vaddr      = b_val;
          end
        end else if ((src != 0) && !tracked(src)) begin
          x_mem_next[slot].res_cause = RES_UNTRACKED;
        end else if (b_st == M_KNOWN) begin
          x_mem_next[slot].res_cause  = RES_EARLY;
          x_mem_next[slot].addr_known = 1'b1;
          x_mem_next[slot].vaddr      = b_val + imm;
        end else if (b_st == M_PENDING) begin
          x_mem_next[slot].res_cause = RES_PENDING;
        end else begin
          x_mem_next[slot].res_cause = RES_UNKNOWN;
        end
        if (u.op == OP_LOAD) begin
          x_evt_next.ld_all++;
          case (x_mem_next[slot].res_cause)
            RES_EARLY:     x_evt_next.ld_all_early++;
            RES_UNKNOWN:   x_evt_next.ld_all_unknown++;
            RES_PENDING:   x_evt_next.ld_all_pending++;
            RES_UNTRACKED: x_evt_next.ld_all_untracked++;
            default:       ;
          endcase
          if (u.rs1 == 2) begin
            x_evt_next.ld_sp++;
            case (x_mem_next[slot].res_cause)
              RES_EARLY: x_evt_next.ld_sp_early++;
              RES_UNKNOWN: x_evt_next.ld_sp_unknown++;
              RES_PENDING: x_evt_next.ld_sp_pending++;
              default: ;
            endcase
          end
        end
      end

      // write rd
      if (gpr_writer(u)) begin
        m_truth[rd] = rec[seq].value;
        if (tracked(rd)) begin
          m_st[rd]    = r_st;
          m_val[rd]   = r_val;
          m_tag[rd]   = r_tag;
          m_delta[rd] = r_delta;
          m_ver[rd]++;
        end
      end

      // checkpoint of the state after this slot
      if (u.branch) begin
        int c;
        c = int'(u.ckpt_id);
        mc_valid[c] = 1'b1;
        mc_tails[c] = rec[seq].tails;
        mc_truth[c] = m_truth;
        for (int r = 0; r < 32; r++) begin
          mc_ver[c][r]   = m_ver[r];
          mc_st[c][r]    = m_st[r];
          mc_val[c][r]   = m_val[r];
          mc_tag[c][r]   = m_tag[r];
          mc_delta[c][r] = m_delta[r];
        end
      end
    endtask

    // One model cycle: predictions for this cycle, then the state at its end
    task m_cycle(bit fire, int grp[4], mlearn_t presented[$], bit rec_v, int rec_seq, bit fl_v,
                 bit elim_en);
      mlearn_t now[$];
      int      ck;
      for (int s = 0; s < 4; s++) begin
        x_elim_v[s]     = 1'b0;
        x_elim[s]       = '0;
        x_mem_next_v[s] = 1'b0;
      end
      x_evt_next = '0;

      // learns registered last cycle, minus squashed producers
      foreach (m_learn_q[i]) begin
        if (!fl_v && !(rec_v && (m_learn_q[i].seq > rec_seq))) now.push_back(m_learn_q[i]);
      end

      if (fl_v) begin
        for (int r = 1; r < 32; r++) begin
          if (tracked(r)) begin
            m_st[r]    = is_base(r) ? M_KNOWN : M_UNKNOWN;
            m_val[r]   = arch_rf[r];
            m_delta[r] = '0;
          end
        end
        m_truth = arch_rf;
        for (int c = 0; c < NUM_CKPTS; c++) mc_valid[c] = 1'b0;
        m_t1_v = 1'b0;
        m_t2_v = 1'b0;
      end else if (rec_v) begin
        ck = int'(rec[rec_seq].u.ckpt_id);
        if (!mc_valid[ck]) fail($sformatf("model: recovery to empty checkpoint %0d", ck));
        for (int r = 1; r < 32; r++) begin
          if (tracked(r) && (m_ver[r] != mc_ver[ck][r])) begin
            m_ver[r] = mc_ver[ck][r];
            if (is_base(r)) begin
              m_st[r]    = mc_st[ck][r];
              m_val[r]   = mc_val[ck][r];
              m_tag[r]   = mc_tag[ck][r];
              m_delta[r] = mc_delta[ck][r];
            end else begin
              m_st[r] = M_UNKNOWN;
            end
          end
        end
        m_truth = mc_truth[ck];
        m_learn_all(now);
        m_t1_v = 1'b0;
        m_t2_v = 1'b0;
      end else begin
        m_learn_all(now);
        if (m_t2_v) begin
          for (int s = 0; s < 4; s++) begin
            if (m_t2[s] >= 0) m_uop(m_t2[s], s, elim_en);
          end
        end
        m_t2_v = m_t1_v;
        m_t2   = m_t1;
        m_t1_v = fire;
        m_t1   = grp;
      end

      // learns presented now are applied next cycle
      m_learn_q.delete();
      foreach (presented[i]) begin
        if (!fl_v && !(rec_v && (presented[i].seq > rec_seq))) m_learn_q.push_back(presented[i]);
      end

      // the model against the true in-order values
      for (int r = 1; r < 32; r++) begin
        if (tracked(r) && (m_st[r] == M_KNOWN) && (m_val[r] !== m_truth[r])) begin
          fail($sformatf("model: x%0d KNOWN %h but true value %h", r, m_val[r], m_truth[r]));
        end
      end
    endtask

    // ==========================================================================
    // Comparison with the DUT
    // ==========================================================================

    task check_lvt();
      for (int r = 1; r < 32; r++) begin
        if (tracked(r)) begin
          wd_rstate_e st;
          u64 value;
          st    = vif.lvt_entry[r].state;
          value = vif.lvt_entry[r].raw + vif.lvt_entry[r].delta;
          if (int'(st) != (m_st[r] == M_KNOWN ? int'(RS_KNOWN) :
                           m_st[r] == M_PENDING ? int'(RS_PENDING) : int'(RS_UNKNOWN))) begin
            fail($sformatf("x%0d state %s, model %0d", r, st.name(), m_st[r]));
          end else if ((st == RS_KNOWN) && (value !== m_val[r])) begin
            fail($sformatf("x%0d KNOWN %h, model %h", r, value, m_val[r]));
          end else if ((st == RS_PENDING) &&
                       ((int'(vif.lvt_entry[r].tag) != (m_tag[r] & 255)) ||
                        (vif.lvt_entry[r].delta !== m_delta[r]))) begin
            fail($sformatf(
                 "x%0d PENDING(%0d,%h), model (%0d,%h)",
                 r,
                 vif.lvt_entry[r].tag,
                 vif.lvt_entry[r].delta,
                 m_tag[r] & 255,
                 m_delta[r]
                 ));
          end
          if ((st == RS_KNOWN) && (value !== m_truth[r])) begin
            fail($sformatf("x%0d KNOWN %h, true value %h", r, value, m_truth[r]));
          end
          if (int'(vif.lvt_ver[r]) != (m_ver[r] & 255)) begin
            fail($sformatf("x%0d version %0d, model %0d", r, vif.lvt_ver[r], m_ver[r] & 255));
          end
        end
      end
    endtask

    task check_registered();
      for (int s = 0; s < 4; s++) begin
        if (vif.mem[s].valid != x_mem_v[s]) begin
          fail($sformatf("mem slot %0d valid %0d, model %0d", s, vif.mem[s].valid, x_mem_v[s]));
        end else if (x_mem_v[s]) begin
          wd_t2_mem_t got;
          got = vif.mem[s];
          if (!got.addr_known) got.vaddr = '0;
          if (got !== x_mem[s]) fail($sformatf("mem slot %0d %p, model %p", s, got, x_mem[s]));
          if (got.addr_known && (got.vaddr !== rec[x_mem_seq[s]].addr)) begin
            fail($sformatf("mem slot %0d address %h, true %h", s, got.vaddr, rec[x_mem_seq[s]].addr
                 ));
          end
          if (got.addr_known) stat_early++;
          if (got.res_cause == RES_PENDING) stat_pending++;
          rec[x_mem_seq[s]].mem_seen  = 1'b1;
          rec[x_mem_seq[s]].mem_known = got.addr_known;
          rec[x_mem_seq[s]].mem_vaddr = vif.mem[s].vaddr;
          rec[x_mem_seq[s]].mem_cause = got.res_cause;
        end
      end
      if (vif.evt !== x_evt) fail($sformatf("events %p, model %p", vif.evt, x_evt));
    endtask

    task check_comb(bit rec_v, int rec_seq, bit fl_v);
      if ((vif.kill.flush != fl_v) || (vif.kill.recover != (rec_v && !fl_v))) begin
        fail($sformatf("kill %p, expected recover %0d flush %0d", vif.kill, rec_v, fl_v));
      end
      if (rec_v && !fl_v && ((vif.kill.rob_tag != rec[rec_seq].u.rob_tag) ||
                             (vif.kill.tails != rec[rec_seq].tails))) begin
        fail($sformatf(
             "kill tag or tails %p, branch tag %0d tails %p",
             vif.kill,
             rec[rec_seq].u.rob_tag,
             rec[rec_seq].tails
             ));
      end
      for (int s = 0; s < 4; s++) begin
        if (vif.elim[s].valid != x_elim_v[s]) begin
          fail($sformatf("elim slot %0d valid %0d, model %0d", s, vif.elim[s].valid, x_elim_v[s]));
        end else if (x_elim_v[s] && (vif.elim[s] !== x_elim[s])) begin
          fail($sformatf("elim slot %0d %p, model %p", s, vif.elim[s], x_elim[s]));
        end
      end
    endtask

    // ==========================================================================
    // Stimulus
    // ==========================================================================

    // Per-cycle plan, filled by directed tests or the random generator
    wd_dec_uop_t plan_uop     [$];
    u64          plan_value   [$];
    int          plan_wb      [$];
    int          plan_inject  [$];
    int          plan_force   [$];
    bit          plan_commit;
    int          plan_recover;
    bit          plan_flush;
    bit          plan_elim_en;
    int          last_group;

    function wd_dec_uop_t mk(wd_op_e op, int rd, int rs1, int rs2, logic [31:0] imm);
      wd_dec_uop_t u;
      u       = '0;
      u.valid = 1'b1;
      u.op    = op;
      u.rd    = gpr_t'(rd);
      u.rs1   = gpr_t'(rs1);
      u.rs2   = gpr_t'(rs2);
      u.imm   = imm;
      u.size  = SIZE_D;
      return u;
    endfunction

    // True result of a uop on the decode-point shadow
    function u64 true_value(wd_dec_uop_t u, u64 given);
      u64 a;
      u64 b;
      a = gen_rf[u.rs1];
      b = gen_rf[u.rs2];
      case (u.op)
        OP_ADDI:  return a + sx12(u.imm);
        OP_LUI:   return sx32(u.imm);
        OP_AUIPC: return u.pc + sx32(u.imm);
        OP_ADD:   return a + b;
        OP_SUB:   return a - b;
        OP_OR:    return a | b;
        OP_XOR:   return a ^ b;
        OP_AND:   return a & b;
        default:  return given;
      endcase
    endfunction

    function int alloc_ckpt();
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (!ckpt_busy[c]) begin
          ckpt_busy[c] = 1'b1;
          return c;
        end
      end
      return -1;
    endfunction

    // Decode the planned group this cycle; returns the first sequence number
    task drive_group(output int grp[4]);
      u64 pc;
      pc = {$urandom, $urandom} & 64'h0000_7fff_ffff_fffc;
      for (int s = 0; s < 4; s++) begin
        grp[s]           = -1;
        vif.dec_uop[s]   = '0;
        vif.dec_alloc[s] = '0;
      end
      for (int s = 0; s < plan_uop.size(); s++) begin
        rec_t r;
        int seq;
        wd_dec_uop_t u;
        u   = plan_uop[s];
        seq = next_seq;
        next_seq++;
        u.rob_tag = rob_tag_t'(tag_next);
        tag_next++;
        u.pc = pc + 64'(4 * s);
        if (u.branch) begin
          int c;
          c = alloc_ckpt();
          if (c < 0) begin
            u.branch = 1'b0;
          end else begin
            u.ckpt_id = ckpt_id_t'(c);
          end
        end
        r           = '0;
        r.u         = u;
        r.value     = true_value(u, plan_value[s]);
        r.addr      = gen_rf[u.rs1] + sx12(u.imm);
        r.gpr_write = gpr_writer(u);
        r.dec_cycle = cycle;
        if (u.op == OP_LOAD || u.op == OP_LR || u.op == OP_AMO) begin
          r.lq_idx     = gen_tails.lq[LQ_IDX_W-1:0];
          gen_tails.lq = gen_tails.lq + 1'b1;
        end
        if (u.op == OP_STORE || u.op == OP_SC || u.op == OP_AMO) begin
          r.sq_idx      = gen_tails.sq[SQ_IDX_W-1:0];
          gen_tails.sq  = gen_tails.sq + 1'b1;
          gen_tails.fed = gen_tails.fed + 1'b1;
        end
        r.tails = gen_tails;
        if (r.gpr_write) gen_rf[u.rd] = r.value;
        gen_rf[0] = '0;
        rec[seq]  = r;
        if (u.branch) snap[seq] = gen_rf;
        inflight.push_back(seq);
        grp[s]                    = seq;
        vif.dec_uop[s]            = u;
        vif.dec_alloc[s].ld_valid = (u.op == OP_LOAD);
        vif.dec_alloc[s].lq_idx   = r.lq_idx;
        vif.dec_alloc[s].st_valid = (u.op == OP_STORE);
        vif.dec_alloc[s].sq_idx   = r.sq_idx;
        vif.dec_tails[s]          = r.tails;
      end
      for (int s = plan_uop.size(); s < 4; s++) vif.dec_tails[s] = gen_tails;
      last_group = grp[0];
    endtask

    // Squash every uop younger than seq
    task squash_after(int seq);
      while ((inflight.size() > 0) && (inflight[$] > seq)) begin
        int y;
        y = inflight.pop_back();
        rec[y].squashed = 1'b1;
        if (rec[y].u.branch) ckpt_busy[rec[y].u.ckpt_id] = 1'b0;
      end
    endtask

    function int port_of(int seq, bit [NUM_LEARN-1:0] used);
      wd_op_e op;
      op = rec[seq].u.op;
      if ((op == OP_LOAD) || (op == OP_LR) || (op == OP_AMO) || (op == OP_SC)) begin
        for (int p = NUM_WB_PORTS; p < NUM_LEARN; p++) if (!used[p]) return p;
      end else begin
        for (int p = 0; p < NUM_WB_PORTS; p++) if (!used[p]) return p;
      end
      return -1;
    endfunction

    // ==========================================================================
    // One cycle
    // ==========================================================================

    task run_cycle();
      int                      grp      [4];
      bit                      fire;
      bit                      rec_v;
      int                      rec_seq;
      bit                      fl_v;
      mlearn_t                 presented[$];
      bit      [NUM_LEARN-1:0] used;

      // state at the start of this cycle
      check_lvt();
      check_registered();

      rec_v   = plan_recover >= 0;
      rec_seq = plan_recover;
      fl_v    = plan_flush;

      // commits, then the oldest tag still uncommitted after them
      begin
        int n;
        n = 0;
        while ((n < 4) && (inflight.size() > 0) && !(rec_v && (inflight[0] > rec_seq))) begin
          int o;
          o = inflight[0];
          if (!rec[o].t2_done || (rec[o].needs_wb && !rec[o].wb_done) ||
              (rec[o].u.branch && !rec[o].resolved) || (!plan_commit && ($urandom_range(
                  3
              ) == 0)))
            break;
          void'(inflight.pop_front());
          rec[o].committed = 1'b1;
          if (rec[o].gpr_write) arch_rf[rec[o].u.rd] = rec[o].value;
          n++;
        end
      end
      vif.commit = '0;
      if (inflight.size() > 0) begin
        vif.commit.oldest_valid = 1'b1;
        vif.commit.oldest_tag   = rec[inflight[0]].u.rob_tag;
      end

      // recovery and vif.flush
      vif.recover = '0;
      vif.flush   = '0;
      if (fl_v) begin
        vif.flush.valid = 1'b1;
        vif.flush.sp    = arch_rf[2];
        vif.flush.s0    = arch_rf[8];
        vif.flush.gp    = arch_rf[3];
        vif.flush.tp    = arch_rf[4];
      end
      if (rec_v) begin
        vif.recover.valid   = 1'b1;
        vif.recover.ckpt_id = rec[rec_seq].u.ckpt_id;
        vif.recover.rob_tag = rec[rec_seq].u.rob_tag;
      end

      // writebacks: squashed producers never reach the core ports, and idle
      // ports carry random payload so that only valid qualifies a learn
      vif.learn = '0;
      for (int idle = 0; idle < NUM_LEARN; idle++) begin
        vif.learn[idle].rob_tag = rob_tag_t'($urandom);
        vif.learn[idle].rd      = gpr_t'($urandom);
        vif.learn[idle].value   = {$urandom, $urandom};
      end
      used = '0;
      foreach (plan_wb[i]) begin
        int s;
        int p;
        s = plan_wb[i];
        if (rec[s].squashed || rec[s].wb_done) continue;
        if (fl_v || (rec_v && !fl_v && (s > rec_seq))) continue;
        p = port_of(s, used);
        if (p < 0) continue;
        used[p]              = 1'b1;
        vif.learn[p].valid   = 1'b1;
        vif.learn[p].rob_tag = rec[s].u.rob_tag;
        vif.learn[p].rd      = rec[s].u.rd;
        vif.learn[p].value   = rec[s].value;
        rec[s].wb_done       = 1'b1;
        presented.push_back('{seq: s, tag: int'(rec[s].u.rob_tag), value: rec[s].value});
      end
      // presented whatever the vif.kill, to check that the tracker drops them
      foreach (plan_force[i]) begin
        int s;
        int p;
        s = plan_force[i];
        p = port_of(s, used);
        if (p < 0) continue;
        used[p]              = 1'b1;
        vif.learn[p].valid   = 1'b1;
        vif.learn[p].rob_tag = rec[s].u.rob_tag;
        vif.learn[p].rd      = rec[s].u.rd;
        vif.learn[p].value   = rec[s].value;
        if (!fl_v && !(rec_v && (s > rec_seq))) rec[s].wb_done = 1'b1;
        presented.push_back('{seq: s, tag: int'(rec[s].u.rob_tag), value: rec[s].value});
      end
      // wrong-path results on the LSU's own ports, with a bogus value
      foreach (plan_inject[i]) begin
        int s;
        s = plan_inject[i];
        for (int p = NUM_WB_PORTS; p < NUM_LEARN; p++) begin
          if (!used[p]) begin
            used[p]              = 1'b1;
            vif.learn[p].valid   = 1'b1;
            vif.learn[p].rob_tag = rec[s].u.rob_tag;
            vif.learn[p].rd      = (rec[s].u.rd == 0) ? gpr_t'(5) : rec[s].u.rd;
            vif.learn[p].value   = rec[s].value ^ 64'hdead_0000_0000_0001;
            presented.push_back('{seq: s, tag: int'(rec[s].u.rob_tag), value: vif.learn[p].value
                                });
            break;
          end
        end
      end

      stat_learn += presented.size();
      stat_inject += plan_inject.size();
      if (fl_v) stat_flush++;
      else if (rec_v) stat_recover++;
      if (fl_v) begin
        while (inflight.size() > 0) begin
          int y;
          y = inflight.pop_back();
          rec[y].squashed = 1'b1;
        end
        for (int c = 0; c < NUM_CKPTS; c++) ckpt_busy[c] = 1'b0;
        gen_rf = arch_rf;
      end else if (rec_v) begin
        squash_after(rec_seq);
        gen_rf    = snap[rec_seq];
        gen_tails = rec[rec_seq].tails;
        tag_next  = int'(rec[rec_seq].u.rob_tag) + 1;
        rec[rec_seq].resolved = 1'b1;
        ckpt_busy[rec[rec_seq].u.ckpt_id] = 1'b0;
      end

      // decode
      fire = 1'b0;
      vif.dec_fire = 1'b0;
      for (int s = 0; s < 4; s++) begin
        grp[s]         = -1;
        vif.dec_uop[s] = '0;
      end
      if ((plan_uop.size() > 0) && !fl_v && !rec_v) begin
        drive_group(grp);
        fire         = 1'b1;
        vif.dec_fire = 1'b1;
      end
      vif.ctrl.elim_en  = plan_elim_en;
      vif.ctrl.early_en = 1'b1;

      // model and combinational outputs
      m_cycle(fire, grp, presented, rec_v && !fl_v, rec_seq, fl_v, plan_elim_en);
      x_mem_v   = x_mem_next_v;
      x_mem     = x_mem_next;
      x_mem_seq = x_mem_next_seq;
      x_evt     = x_evt_next;
      #2;
      check_comb(rec_v, rec_seq, fl_v);

      // what a core does with T2
      if (!fl_v && !rec_v) begin
        for (int s = 0; s < 4; s++) begin
          if (x_elim_v[s] || vif.elim[s].valid) begin
            int seq;
            seq = find_tag(int'(vif.elim[s].rob_tag));
            if (seq >= 0) begin
              rec[seq].elim = vif.elim[s].valid;
              if (vif.elim[s].valid) stat_elim++;
              rec[seq].elim_cycle = cycle;
              if (vif.elim[s].valid && (vif.elim[s].value !== rec[seq].value)) begin
                fail($sformatf(
                     "eliminated x%0d = %h, true %h",
                     vif.elim[s].rd,
                     vif.elim[s].value,
                     rec[seq].value
                     ));
              end
            end
          end
        end
        mark_t2_done();
      end

      plan_uop.delete();
      plan_value.delete();
      plan_wb.delete();
      plan_inject.delete();
      plan_force.delete();
      plan_recover = -1;
      plan_flush   = 1'b0;
      plan_commit  = 1'b0;

      @(posedge vif.clk);
      #1;
      cycle++;
    endtask

    function int find_tag(int tag);
      for (int i = inflight.size() - 1; i >= 0; i--) begin
        if (int'(rec[inflight[i]].u.rob_tag) == tag) return inflight[i];
      end
      return -1;
    endfunction

    // Groups that left T2 this cycle settle their writeback need
    task mark_t2_done();
      foreach (inflight[i]) begin
        int s;
        s = inflight[i];
        if (!rec[s].t2_done && (rec[s].dec_cycle + 2 <= cycle)) begin
          rec[s].t2_done = 1'b1;
          rec[s].needs_wb = rec[s].gpr_write && !rec[s].elim;
          rec[s].wb_cycle = cycle + 1 +
              (($urandom_range(7) == 0) ? $urandom_range(40) : $urandom_range(8));
          rec[s].resolve_cycle = rec[s].dec_cycle + 7 + $urandom_range(20);
          rec[s].mispredict = $urandom_range(99) < 25;
        end
      end
    endtask

    // ==========================================================================
    // Test control
    // ==========================================================================

    task do_reset();
      vif.rst_n     = 1'b0;
      vif.dec_fire  = 1'b0;
      vif.dec_uop   = '0;
      vif.dec_alloc = '0;
      vif.dec_tails = '0;
      vif.learn     = '0;
      vif.commit    = '0;
      vif.recover   = '0;
      vif.flush     = '0;
      vif.ctrl      = '0;
      repeat (3) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      m_reset();
      inflight.delete();
      for (int c = 0; c < NUM_CKPTS; c++) ckpt_busy[c] = 1'b0;
      for (int r = 0; r < 32; r++) begin
        gen_rf[r]  = '0;
        arch_rf[r] = '0;
      end
      gen_tails    = '0;
      plan_recover = -1;
      plan_flush   = 1'b0;
      plan_commit  = 1'b0;
      plan_elim_en = 1'b1;
      plan_uop.delete();
      plan_value.delete();
      plan_wb.delete();
      plan_inject.delete();
      plan_force.delete();
      tag_next = 0;
    endtask

    task begin_test(string name);
      running      = name;
      test_errors  = 0;
      stat_elim    = 0;
      stat_early   = 0;
      stat_pending = 0;
      stat_recover = 0;
      stat_flush   = 0;
      stat_learn   = 0;
      stat_inject  = 0;
      cycle        = 0;
      do_reset();
    endtask

    task end_test(string name);
      // drain so that late mismatches are seen
      repeat (4) run_cycle();
      if (cycle > WATCHDOG) fail("watchdog");
      $display(
          "  %0d cycles: %0d eliminated, %0d early and %0d pending addresses, %0d learns, %0d wrong-path learns, %0d recoveries, %0d flushes",
          cycle, stat_elim, stat_early, stat_pending, stat_learn, stat_inject, stat_recover,
          stat_flush);
      $display("TEST %s %s", name, (test_errors == 0) ? "PASS" : "FAIL");
    endtask

    task idle(int n);
      repeat (n) begin
        if (cycle > WATCHDOG) return;
        run_cycle();
      end
    endtask

    // Directed helpers
    task add(wd_dec_uop_t u, u64 value = '0);
      plan_uop.push_back(u);
      plan_value.push_back(value);
    endtask

    function wd_dec_uop_t branch_uop();
      wd_dec_uop_t u;
      u        = mk(OP_OTHER, 0, 1, 0, 0);
      u.branch = 1'b1;
      return u;
    endfunction

    task set_flush_values(u64 sp_value, u64 s0_value);
      arch_rf[2] = sp_value;
      arch_rf[8] = s0_value;
      arch_rf[3] = 64'h0000_0000_1000_0800;
      arch_rf[4] = 64'h0000_0000_2000_0000;
      plan_flush = 1'b1;
      run_cycle();
    endtask

    function u64 dut_value(int r);
      return vif.lvt_entry[r].raw + vif.lvt_entry[r].delta;
    endfunction

    function wd_rstate_e dut_state(int r);
      return vif.lvt_entry[r].state;
    endfunction

    task expect_known(int r, u64 value, string what);
      if (dut_state(r) != RS_KNOWN)
        fail($sformatf("%s: x%0d is %s, not KNOWN", what, r, dut_state(r).name()));
      else if (dut_value(r) !== value)
        fail($sformatf("%s: x%0d = %h, expected %h", what, r, dut_value(r), value));
    endtask

    task expect_state(int r, wd_rstate_e st, string what);
      if (dut_state(r) != st)
        fail($sformatf("%s: x%0d is %s, expected %s", what, r, dut_state(r).name(), st.name()));
    endtask


    localparam int RA = 1;
    localparam int SP = 2;
    localparam int GP = 3;
    localparam int TP = 4;
    localparam int S0 = 8;
    localparam int A0 = 10;
    localparam int A5 = 15;

    localparam u64 STACK_TOP = 64'h0000_003f_ffff_f000;
    localparam u64 FRAME_TOP = 64'h0000_003f_ffff_f800;

    task dec_now(output int first);
      run_cycle();
      first = last_group;
    endtask

    function wd_dec_uop_t csrrw(int rd);
      return mk(OP_OTHER, rd, rd, 0, 0);
    endfunction

    // Run until the given cycle, with one planned event at each listed offset
    task idle_until(int target);
      while (cycle < target) run_cycle();
    endtask

    // ==========================================================================
    // Four dependent sp updates in one group
    // ==========================================================================

    task test_four_sp_updates();
      int g;
      int h;
      begin_test("four_sp_updates");
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      for (int k = 0; k < 4; k++) add(mk(OP_ADDI, SP, SP, 0, -16));
      dec_now(g);
      idle(3);
      for (int k = 0; k < 4; k++) begin
        if (!rec[g+k].elim) fail($sformatf("addi %0d not eliminated", k));
        else if (rec[g+k].elim_cycle != rec[g].elim_cycle)
          fail("four updates took more than one cycle");
      end
      if (rec[g].elim_cycle != rec[g].dec_cycle + 2) fail("elimination not in D+2");
      expect_known(SP, STACK_TOP - 64, "after four updates");

      add(mk(OP_ADDI, SP, SP, 0, -32));
      add(mk(OP_LOAD, A0, SP, 0, 24), 64'h1111);
      add(mk(OP_ADDI, SP, SP, 0, -32));
      add(mk(OP_STORE, 0, SP, A0, 8));
      dec_now(h);
      idle(3);
      if (!rec[h+1].mem_known || (rec[h+1].mem_vaddr !== STACK_TOP - 64 - 32 + 24)) begin
        fail($sformatf("load address %h", rec[h+1].mem_vaddr));
      end
      if (!rec[h+3].mem_known || (rec[h+3].mem_vaddr !== STACK_TOP - 128 + 8)) begin
        fail($sformatf("store address %h", rec[h+3].mem_vaddr));
      end
      expect_known(SP, STACK_TOP - 128, "after mixed group");
      end_test("four_sp_updates");
    endtask

    // ==========================================================================
    // R1: vif.learn in the cycle a dependent addi is in T2
    // ==========================================================================

    task test_r1_learn_race(int offset);
      int p;
      int d;
      int a;
      begin_test($sformatf("r1_learn_race_%0d", offset + 1));
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_SUB, SP, SP, A5, 0));
      dec_now(p);
      idle(3);
      expect_state(SP, RS_PENDING, "after sub");
      // addi in T2 at d+2, writeback presented at d+2-offset
      d = cycle;
      for (int t = 0; t < 6; t++) begin
        if (t == 0) add(mk(OP_ADDI, SP, SP, 0, -16));
        if (t == 2 - offset) plan_wb.push_back(p);
        if (t == 0) dec_now(a);
        else run_cycle();
      end
      idle(2);
      expect_known(SP, STACK_TOP - 16, "sub then addi");
      end_test($sformatf("r1_learn_race_%0d", offset + 1));
    endtask

    // R1: a wrong-path load returns in the recovery cycle
    task test_r1_wrong_path_result();
      int b;
      int l;
      int reg_w;
      reg_w = track_all ? A0 : S0;
      begin_test("r1_wrong_path_result");
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_ADDI, reg_w, 0, 0, 12'h55));
      add(branch_uop());
      dec_now(b);
      add(mk(OP_LOAD, reg_w, SP, 0, 8), 64'h1234);
      add(mk(OP_ADDI, SP, reg_w, 0, 0));
      dec_now(l);
      idle(8);
      plan_recover = b + 1;
      plan_inject.push_back(l);
      run_cycle();
      idle(2);
      if (track_all) expect_state(A0, RS_UNKNOWN, "wrong-path load target");
      else expect_known(S0, 64'h55, "wrong-path load target");
      expect_known(SP, STACK_TOP, "restored sp");
      end_test("r1_wrong_path_result");
    endtask

    // ==========================================================================
    // R2: checkpoint taken in the vif.learn cycle of its base producer
    // ==========================================================================

    task test_r2_ckpt_learn_cycle(int offset);
      int l;
      int b;
      int o;
      begin_test($sformatf("r2_ckpt_learn_cycle_%0d", offset + 2));
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_LOAD, S0, SP, 0, 16), 64'h0000_003f_ffff_e000);
      dec_now(l);
      idle(3);
      // branch in T2 at cycle+2, vif.learn presented at cycle+2-offset
      for (int t = 0; t < 5; t++) begin
        if (t == 0) add(branch_uop());
        if (t == 2 - offset) plan_wb.push_back(l);
        if (t == 0) dec_now(b);
        else run_cycle();
      end
      add(csrrw(S0), 64'h4444);
      dec_now(o);
      idle_until(rec[b].dec_cycle + 8);
      plan_recover = b;
      run_cycle();
      expect_known(S0, 64'h0000_003f_ffff_e000, "s0 restored from checkpoint");
      end_test($sformatf("r2_ckpt_learn_cycle_%0d", offset + 2));
    endtask

    // ==========================================================================
    // R7: loop with a mispredict
    // ==========================================================================

    task test_r7_loop();
      int p;
      int b;
      int w;
      int i1;
      int i2;
      int reg_l;
      u64 base;
      reg_l = track_all ? A5 : S0;
      begin_test("r7_loop");
      if (track_all) begin
        set_flush_values(STACK_TOP, FRAME_TOP);
        idle(1);
        add(mk(OP_OTHER, A5, 0, 0, 0), 64'h7000);
        dec_now(p);
        idle(3);
        plan_wb.push_back(p);
        run_cycle();
        idle(2);
        expect_known(A5, 64'h7000, "a5 before the loop");
        add(branch_uop());
        dec_now(b);
        add(mk(OP_OTHER, A5, 0, 0, 0), 64'h9999);
        dec_now(w);
        idle(8);
        plan_recover = b;
        run_cycle();
        expect_state(A5, RS_UNKNOWN, "a5 after the mispredict");
        base = 64'h7000;
      end else begin
        idle(1);
        base = '0;
      end
      add(mk(OP_ADDI, reg_l, reg_l, 0, 8));
      add(mk(OP_LOAD, A0, reg_l, 0, 0), 64'h1);
      dec_now(i1);
      idle(3);
      if (rec[i1].elim) fail("first addi eliminated from an UNKNOWN source");
      if (rec[i1+1].mem_cause != RES_PENDING)
        fail($sformatf("first load cause %s", rec[i1+1].mem_cause.name()));
      expect_state(reg_l, RS_PENDING, "after first addi");
      plan_wb.push_back(i1);
      run_cycle();
      idle(2);
      expect_known(reg_l, base + 8, "after first writeback");
      add(mk(OP_ADDI, reg_l, reg_l, 0, 8));
      add(mk(OP_LOAD, A0, reg_l, 0, 0), 64'h2);
      dec_now(i2);
      idle(3);
      if (!rec[i2].elim) fail("second addi not eliminated");
      if (!rec[i2+1].mem_known || (rec[i2+1].mem_vaddr !== base + 16)) begin
        fail($sformatf("second load address %h", rec[i2+1].mem_vaddr));
      end
      end_test("r7_loop");
    endtask

    // ==========================================================================
    // R9: restored raw value plus delta used by the next group
    // ==========================================================================

    task test_r9_recover_add(int when);
      int g;
      int o;
      int n;
      int r;
      begin_test($sformatf("r9_recover_add_%0d", when));
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_SUB, SP, SP, A5, 0));
      add(mk(OP_ADDI, SP, SP, 0, -32));
      add(branch_uop());
      dec_now(g);
      idle(3);
      if (when == 0) plan_wb.push_back(g);
      run_cycle();
      add(csrrw(SP), 64'h5555);
      dec_now(o);
      idle_until(rec[g].dec_cycle + 9);
      if (when == 1) plan_wb.push_back(g);
      run_cycle();
      plan_recover = g + 2;
      if (when == 2) plan_wb.push_back(g);
      run_cycle();
      r = cycle;
      if (when == 3) plan_wb.push_back(g);
      add(mk(OP_ADDI, SP, SP, 0, 8));
      add(mk(OP_LOAD, A0, SP, 0, 0), 64'h3);
      dec_now(n);
      idle(3);
      if (!rec[n].elim || (rec[n].elim_cycle != r + 2)) fail("addi after recovery not eliminated");
      if (!rec[n+1].mem_known || (rec[n+1].mem_vaddr !== STACK_TOP - 24)) begin
        fail($sformatf(
             "load after recovery: known %0d address %h", rec[n+1].mem_known, rec[n+1].mem_vaddr));
      end
      expect_known(SP, STACK_TOP - 24, "sp after recovery");
      end_test($sformatf("r9_recover_add_%0d", when));
    endtask

    // ==========================================================================
    // Learn of a committed load in a recovery cycle
    // ==========================================================================

    // sp is reloaded from the slot it was just stored to, a branch follows,
    // and a wrong-path addi moves sp again. The load writes back one cycle
    // before the recovery and commits in the recovery cycle itself.
    task test_learn_committed_load(int variant);
      int g;
      int n;
      u64 reload;
      reload = STACK_TOP - 64'h80;
      begin_test($sformatf("learn_committed_load_%0d", variant));
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_STORE, 0, GP, SP, 16));
      add(mk(OP_LOAD, SP, GP, 0, 16), reload);
      add(branch_uop());
      dec_now(g);
      if (variant == 1) begin
        add(mk(OP_ADDI, SP, SP, 0, -64));
        run_cycle();
      end
      idle_until(rec[g].dec_cycle + 8);
      plan_wb.push_back(g + 1);
      run_cycle();
      plan_commit  = 1'b1;
      plan_recover = g + 2;
      run_cycle();
      if (!rec[g+1].committed) fail("load not committed in the recovery cycle");
      expect_known(SP, reload, "sp after the recovery");
      add(mk(OP_ADDI, SP, SP, 0, -64));
      dec_now(n);
      idle(3);
      if (!rec[n].elim) fail("sp update after the recovery not eliminated");
      end_test($sformatf("learn_committed_load_%0d", variant));
    endtask

    // ==========================================================================
    // csrrw sp at trap entry
    // ==========================================================================

    task trap_group(output int g, input bit with_branch);
      add(csrrw(SP), 64'h0000_003f_0000_8000);
      add(mk(OP_ADDI, SP, SP, 0, -16));
      add(mk(OP_LOAD, A0, SP, 0, 8), 64'h77);
      if (with_branch) add(branch_uop());
      dec_now(g);
    endtask

    task test_csrrw_trap(int variant);
      int g;
      int b;
      int o;
      begin_test($sformatf("csrrw_trap_%0d", variant));
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      if (variant == 3) begin
        add(branch_uop());
        dec_now(b);
      end
      trap_group(g, variant == 2);
      idle(3);
      if (rec[g+2].mem_cause != RES_PENDING) fail("trap load not PENDING on csrrw");
      case (variant)
        0, 1: begin
          // value arrives with the vif.flush, or one cycle before it
          if (variant == 1) begin
            plan_wb.push_back(g);
            run_cycle();
          end
          arch_rf[2] = 64'h0000_003f_0000_1000;
          plan_flush = 1'b1;
          if (variant == 0) plan_force.push_back(g);
          run_cycle();
          idle(1);
          expect_known(SP, arch_rf[2], "vif.flush value wins");
        end
        2: begin
          add(csrrw(SP), 64'h6666);
          dec_now(o);
          idle_until(rec[g].dec_cycle + 8);
          plan_recover = g + 3;
          plan_wb.push_back(g);
          run_cycle();
          expect_state(SP, RS_PENDING, "restored before the vif.learn");
          run_cycle();
          expect_known(SP, 64'h0000_003f_0000_8000 - 16, "vif.learn applied to restored sp");
        end
        default: begin
          idle_until(rec[b].dec_cycle + 8);
          plan_recover = b;
          plan_force.push_back(g);
          run_cycle();
          idle(1);
          expect_known(SP, STACK_TOP, "squashed csrrw ignored");
        end
      endcase
      end_test($sformatf("csrrw_trap_%0d", variant));
    endtask

    // ==========================================================================
    // Recovery after the pending producer of sp was squashed
    // ==========================================================================

    task test_squashed_producer_unknown();
      int b0;
      int p;
      int b1;
      int n;
      begin_test("squashed_producer_unknown");
      add(branch_uop());
      dec_now(b0);
      add(mk(OP_ADDI, SP, SP, 0, -16));
      dec_now(p);
      add(branch_uop());
      dec_now(b1);
      idle(6);
      expect_state(SP, RS_PENDING, "sp pending on its own addi");
      plan_wb.push_back(p);
      run_cycle();
      plan_recover = b0;
      plan_inject.push_back(p);
      run_cycle();
      expect_state(SP, RS_UNKNOWN, "sp after recovery");
      idle(2);
      expect_state(SP, RS_UNKNOWN, "sp stays UNKNOWN");
      add(csrrw(SP), 64'h0000_003f_0000_4000);
      dec_now(n);
      if (rec[n].u.rob_tag != rec[p].u.rob_tag) fail("tag of the squashed producer not reused");
      idle(3);
      plan_wb.push_back(n);
      run_cycle();
      idle(1);
      expect_known(SP, 64'h0000_003f_0000_4000, "sp from the reused tag");
      end_test("squashed_producer_unknown");
    endtask

    task test_squashed_producer_pending();
      int p0;
      int g;
      int p;
      begin_test("squashed_producer_pending");
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_SUB, SP, SP, A5, 0));
      dec_now(p0);
      add(mk(OP_ADDI, SP, SP, 0, -8));
      add(branch_uop());
      dec_now(g);
      add(csrrw(SP), 64'h1234_5678);
      dec_now(p);
      idle(6);
      plan_wb.push_back(p);
      run_cycle();
      idle(1);
      expect_known(SP, 64'h1234_5678, "wrong-path csrrw learned");
      plan_recover = g + 1;
      plan_inject.push_back(p);
      run_cycle();
      expect_state(SP, RS_PENDING, "sp back to PENDING on the older sub");
      idle(1);
      plan_wb.push_back(p0);
      run_cycle();
      idle(1);
      expect_known(SP, STACK_TOP - 8, "sp after the sub writes back");
      end_test("squashed_producer_pending");
    endtask

    // ==========================================================================
    // A vif.learn matches every register pending on the producer
    // ==========================================================================

    task test_copied_pending();
      int g;
      int h;
      int o;
      begin_test("copied_pending");
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(mk(OP_LOAD, S0, SP, 0, 0), 64'h0000_003f_ffff_c000);
      add(mk(OP_ADDI, SP, S0, 0, -64));
      dec_now(g);
      idle(3);
      expect_state(SP, RS_PENDING, "sp copies the pending s0");
      plan_wb.push_back(g);
      run_cycle();
      idle(1);
      expect_known(S0, 64'h0000_003f_ffff_c000, "s0 learned");
      expect_known(SP, 64'h0000_003f_ffff_c000 - 64, "sp learned from the s0 producer");

      add(mk(OP_LOAD, S0, SP, 0, 0), 64'h0000_003f_ffff_a000);
      add(mk(OP_ADDI, SP, S0, 0, -64));
      add(branch_uop());
      dec_now(h);
      add(csrrw(SP), 64'h1);
      add(csrrw(S0), 64'h2);
      dec_now(o);
      idle(3);
      plan_wb.push_back(h);
      run_cycle();
      idle_until(rec[h].dec_cycle + 8);
      plan_recover = h + 2;
      run_cycle();
      expect_known(S0, 64'h0000_003f_ffff_a000, "s0 from the checkpoint capture");
      expect_known(SP, 64'h0000_003f_ffff_a000 - 64, "sp from the checkpoint capture");
      end_test("copied_pending");
    endtask

    // ==========================================================================
    // Wrong-path writeback applied in the recovery cycle
    // ==========================================================================

    // The writeback is presented in the cycle before the recovery, so it is
    // applied in the recovery cycle to a base, a copy and a younger row that
    // all wait on it. The tag and the row are then used again.
    task test_wrong_path_learn_at_recovery();
      int b;
      int p;
      int n;
      int reg_c;
      reg_c = track_all ? A0 : S0;
      begin_test("wrong_path_learn_at_recovery");
      set_flush_values(STACK_TOP, FRAME_TOP);
      idle(1);
      add(branch_uop());
      dec_now(b);
      add(csrrw(SP), 64'h0000_003f_0000_4440);
      add(mk(OP_ADDI, reg_c, SP, 0, 8));
      add(branch_uop());
      dec_now(p);
      idle_until(rec[b].dec_cycle + 8);
      expect_state(SP, RS_PENDING, "sp waits on the wrong-path producer");
      plan_wb.push_back(p);
      run_cycle();
      plan_recover = b;
      run_cycle();
      expect_known(SP, STACK_TOP, "sp restored");
      if (track_all) expect_state(A0, RS_UNKNOWN, "copy written since the branch");
      else expect_known(S0, FRAME_TOP, "s0 restored");

      // The recovery freed the branch's own checkpoint as well, so the
      // second branch takes the younger row
      add(csrrw(SP), 64'h0000_003f_0000_5550);
      add(branch_uop());
      add(branch_uop());
      dec_now(n);
      if (rec[n].u.rob_tag != rec[p].u.rob_tag) fail("producer tag not used again");
      if (rec[n+2].u.ckpt_id != rec[p+2].u.ckpt_id) fail("checkpoint not used again");
      idle(3);
      expect_state(SP, RS_PENDING, "sp waits on the reused tag");
      idle_until(rec[n].dec_cycle + 7);
      plan_wb.push_back(n);
      run_cycle();
      idle(1);
      expect_known(SP, 64'h0000_003f_0000_5550, "sp from the reused tag");
      add(csrrw(SP), 64'h6);
      dec_now(p);
      idle_until(rec[p].dec_cycle + 8);
      plan_recover = n + 2;
      run_cycle();
      expect_known(SP, 64'h0000_003f_0000_5550, "sp from the reused checkpoint");
      end_test("wrong_path_learn_at_recovery");
    endtask

    // ==========================================================================
    // Random streams
    // ==========================================================================

    function int pick_reg();
      int pool[8] = '{0, RA, SP, GP, TP, S0, A0, A5};
      int k;
      k = $urandom_range(99);
      if (k < 35) return SP;
      if (k < 50) return S0;
      return pool[$urandom_range(7)];
    endfunction

    function logic [31:0] rand_imm12();
      int k;
      logic [11:0] imm;
      k = $urandom_range(9);
      if (k < 7) return 32'(($signed($urandom_range(63)) - 32) * 8);
      imm = 12'($urandom);
      return {{20{imm[11]}}, imm};
    endfunction

    function wd_dec_uop_t rand_uop(output u64 value);
      wd_dec_uop_t u;
      int k;
      value = {$urandom, $urandom};
      k = $urandom_range(99);
      if (k < 28) begin
        u = mk(OP_ADDI, pick_reg(), pick_reg(), 0, rand_imm12());
      end else if (k < 46) begin
        u = mk(OP_LOAD, pick_reg(), pick_reg(), 0, rand_imm12());
        u.fp = $urandom_range(9) == 0;
        u.size = wd_size_e'($urandom_range(3));
        if ($urandom_range(1) == 0) value = STACK_TOP - 64'($urandom_range(4095));
      end else if (k < 56) begin
        u = mk(OP_STORE, 0, pick_reg(), pick_reg(), rand_imm12());
      end else if (k < 63) begin
        u = mk(OP_OTHER, pick_reg(), pick_reg(), pick_reg(), 0);
        if ($urandom_range(1) == 0) value = STACK_TOP - 64'($urandom_range(4095));
      end else if (k < 66) begin
        u = mk(OP_LUI, pick_reg(), 0, 0, $urandom & 32'hffff_f000);
      end else if (k < 69) begin
        u = mk(OP_AUIPC, pick_reg(), 0, 0, $urandom & 32'hffff_f000);
      end else if (k < 80) begin
        wd_op_e ops[5] = '{OP_ADD, OP_OR, OP_XOR, OP_SUB, OP_AND};
        u = mk(
            ops[$urandom_range(
                4
            )],
            pick_reg(),
            ($urandom_range(
                1
            ) == 0) ? 0 : pick_reg(),
            ($urandom_range(
                1
            ) == 0) ? 0 : pick_reg(),
            0
        );
      end else if (k < 83) begin
        wd_op_e ops[3] = '{OP_AMO, OP_LR, OP_SC};
        u = mk(ops[$urandom_range(2)], pick_reg(), pick_reg(), pick_reg(), 0);
      end else if (k < 96) begin
        u = branch_uop();
        if ($urandom_range(3) == 0) u.rd = gpr_t'(RA);
      end else begin
        u = mk(($urandom_range(1) == 0) ? OP_FENCE : OP_TLBSYS, 0, 0, 0, 0);
      end
      return u;
    endfunction

    task random_plan(int flush_rate, int inject_rate);
      int rsel;
      rsel = -1;
      foreach (inflight[i]) begin
        int s;
        s = inflight[i];
        if (rec[s].t2_done && rec[s].needs_wb && !rec[s].wb_done && (rec[s].wb_cycle <= cycle)) begin
          plan_wb.push_back(s);
        end
        if (rec[s].u.branch && rec[s].t2_done && !rec[s].resolved &&
            (rec[s].resolve_cycle <= cycle)) begin
          if (rec[s].mispredict) begin
            if (rsel < 0) rsel = s;
          end else if (rsel < 0) begin
            rec[s].resolved = 1'b1;
            ckpt_busy[rec[s].u.ckpt_id] = 1'b0;
          end
        end
      end
      plan_recover = rsel;
      plan_flush   = (flush_rate > 0) && ($urandom_range(flush_rate - 1) == 0);
      if ((rsel >= 0) || plan_flush) begin
        if ($urandom_range(99) < inject_rate) begin
          for (int i = inflight.size() - 1; i >= 0; i--) begin
            int s;
            s = inflight[i];
            if ((plan_flush || (s > rsel)) && rec[s].gpr_write && !rec[s].wb_done) begin
              plan_inject.push_back(s);
              break;
            end
          end
        end
      end
      if (!plan_flush && (rsel < 0) && (inflight.size() < 56) && ($urandom_range(9) < 7)) begin
        int n;
        n = 1 + $urandom_range(3);
        for (int k = 0; k < n; k++) begin
          u64 value;
          wd_dec_uop_t u;
          u = rand_uop(value);
          add(u, value);
        end
      end
      if ($urandom_range(199) == 0) plan_elim_en = !plan_elim_en;
    endtask

    task random_run(int cycles, int flush_rate, int inject_rate);
      directed = 1'b0;
      for (int c = 0; c < cycles; c++) begin
        if (cycle > WATCHDOG) break;
        random_plan(flush_rate, inject_rate);
        run_cycle();
      end
      directed = 1'b1;
    endtask

    task test_random(string name, int cycles, int flush_rate, int inject_rate);
      begin_test(name);
      set_flush_values(STACK_TOP, FRAME_TOP);
      random_run(cycles, flush_rate, inject_rate);
      end_test(name);
    endtask

    // Reset in the middle of traffic, then a group in the first cycle after it
    task test_reset_mid_traffic();
      int g;
      begin_test("reset_mid_traffic");
      set_flush_values(STACK_TOP, FRAME_TOP);
      random_run(400, 150, 30);
      #3;
      begin_test("reset_mid_traffic");
      for (int r = 1; r < 32; r++)
        if (dut_state(r) != RS_UNKNOWN) fail("register known after reset");
      add(mk(OP_LUI, SP, 0, 0, 32'h7fff_f000));
      add(mk(OP_ADDI, SP, SP, 0, -16));
      add(mk(OP_LOAD, A0, SP, 0, 8), 64'h9);
      dec_now(g);
      idle(3);
      if (!rec[g+1].elim || !rec[g+2].mem_known) fail("first group after reset not tracked");
      random_run(400, 150, 30);
      end_test("reset_mid_traffic");
    endtask

    // ==========================================================================
    // Test list
    // ==========================================================================

    task run_tests(string name);
      directed = 1'b1;
      if (name == "all" || name == "four_sp_updates") test_four_sp_updates();
      if (name == "all" || name == "r1_learn_race") begin
        for (int offset = -1; offset <= 2; offset++) test_r1_learn_race(offset);
      end
      if (name == "all" || name == "r1_wrong_path_result") test_r1_wrong_path_result();
      if (name == "all" || name == "r2_ckpt_learn_cycle") begin
        for (int offset = -2; offset <= 1; offset++) test_r2_ckpt_learn_cycle(offset);
      end
      if (name == "all" || name == "r7_loop") test_r7_loop();
      if (name == "all" || name == "r9_recover_add") begin
        for (int when = 0; when < 4; when++) test_r9_recover_add(when);
      end
      if (name == "all" || name == "csrrw_trap") begin
        for (int variant = 0; variant < 4; variant++) test_csrrw_trap(variant);
      end
      if (name == "all" || name == "squashed_producer") begin
        test_squashed_producer_unknown();
        test_squashed_producer_pending();
      end
      if (name == "all" || name == "copied_pending") test_copied_pending();
      if (name == "all" || name == "wrong_path_learn_at_recovery") begin
        test_wrong_path_learn_at_recovery();
      end
      if (name == "all" || name == "learn_committed_load") begin
        for (int variant = 0; variant < 2; variant++) test_learn_committed_load(variant);
      end
      if (name == "all" || name == "random") begin
        test_random("random_plain", 4000, 0, 0);
        test_random("random_recover_flush", 6000, 200, 40);
        test_random("random_flush_heavy", 3000, 25, 60);
      end
      if (name == "all" || name == "reset_mid_traffic") test_reset_mid_traffic();
    endtask

  endclass

endpackage
