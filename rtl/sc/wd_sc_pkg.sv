// ============================================================================
// wd_sc_pkg.sv  Stack-cache geometry and internal types
// ============================================================================

package wd_sc_pkg;

  import wd_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned SC_WAY_W = $clog2(SC_WAYS);
  localparam int unsigned SC_BANKS = LINE_BYTES / (XLEN / 8);
  localparam int unsigned SC_BANK_W = $clog2(SC_BANKS);
  localparam int unsigned SC_COPIES = NUM_SC_PORTS;
  localparam int unsigned SC_COPY_W = $clog2(SC_COPIES);
  localparam int unsigned SC_WORD_LSB = 3;
  localparam int unsigned SC_LRU_W = SC_WAYS * (SC_WAYS - 1) / 2;
  localparam int unsigned SC_MISS_PORTS = NUM_SC_PORTS + 1;
  localparam int unsigned SC_WR_MISS_PORT = NUM_SC_PORTS;
  localparam int unsigned SC_TOUCHES = NUM_SC_PORTS + 1;

  localparam int unsigned SC_COH_LATENCY = 2;

  typedef logic [SC_WAY_W-1:0] sc_way_t;
  typedef logic [SC_WAYS-1:0] sc_ways_t;
  typedef logic [SC_BANK_W-1:0] sc_bank_t;
  typedef logic [SC_BANKS-1:0] sc_banks_t;
  typedef logic [SC_LRU_W-1:0] sc_lru_t;
  typedef logic [SC_COPY_W-1:0] sc_copy_t;

  // ==========================================================================
  // Internal interfaces
  // ==========================================================================

  // Tag compare of one line against its set
  typedef struct packed {
    logic     hit;
    sc_way_t  way;
    wd_mesi_e state;
  } sc_lookup_t;

  // Types and helpers that carry a set, row or tag, for a stack cache of SETS
  // sets. The class only scopes them and is never constructed, and it is
  // declared in this package like every other stack-cache type.
  /* verilator lint_off DECLFILENAME */
  virtual class sc_types #(
      parameter int unsigned SETS = SC_SETS
  );
    localparam int unsigned SET_W = $clog2(SETS);
    localparam int unsigned ROW_W = SET_W + SC_WAY_W;
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;

    typedef logic [SET_W-1:0] sc_set_t;
    typedef logic [ROW_W-1:0] sc_row_t;
    typedef logic [TAG_W-1:0] sc_tag_t;

    // State change of one way
    typedef struct packed {
      logic     valid;
      sc_set_t  set;
      sc_way_t  way;
      wd_mesi_e state;
    } sc_state_upd_t;

    // New line written into one way
    typedef struct packed {
      logic     valid;
      sc_set_t  set;
      sc_way_t  way;
      sc_tag_t  tag;
      wd_mesi_e state;
    } sc_install_t;

    // Recency update of one way
    typedef struct packed {
      logic    valid;
      sc_set_t set;
      sc_way_t way;
    } sc_touch_t;

    // Replacement choice for one set. Held is set when every way is valid
    // and held, and the fill must then wait.
    typedef struct packed {
      sc_way_t  way;
      sc_tag_t  tag;
      wd_mesi_e state;
      logic     held;
    } sc_victim_t;

    // Bank read taken from a read port by the coherence, fill or write path
    typedef struct packed {
      logic      valid;
      sc_row_t   row;
      sc_banks_t banks;
    } sc_steal_t;

    // Doubleword write into both copies, also used for read bypass
    typedef struct packed {
      logic     valid;
      sc_row_t  row;
      sc_bank_t bank;
      xlen_t    data;
    } sc_word_wr_t;

    // Each helper takes one field of the line address
    /* verilator lint_off UNUSEDSIGNAL */
    static function automatic sc_set_t sc_line_set(line_addr_t line);
      return line[SET_W-1:0];
    endfunction

    static function automatic sc_tag_t sc_line_tag(line_addr_t line);
      return line[LINE_ADDR_W-1:SET_W];
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    static function automatic sc_row_t sc_make_row(sc_set_t set, sc_way_t way);
      return {set, way};
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Pair index of ways a < b in the recency matrix
  function automatic int unsigned sc_lru_pair(int unsigned a, int unsigned b);
    return a * SC_WAYS - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  // Bit (a, b) set means way a was used more recently than way b. Touched
  // ways move above untouched ones and keep their order among themselves.
  function automatic sc_lru_t sc_lru_touch(sc_lru_t lru, sc_ways_t touched);
    sc_lru_t next;
    next = lru;
    for (int unsigned a = 0; a < SC_WAYS; a++) begin
      for (int unsigned b = a + 1; b < SC_WAYS; b++) begin
        if (touched[a] && !touched[b]) begin
          next[sc_lru_pair(a, b)] = 1'b1;
        end else if (!touched[a] && touched[b]) begin
          next[sc_lru_pair(a, b)] = 1'b0;
        end
      end
    end
    return next;
  endfunction

  // Least recently used way among the candidates, one-hot
  function automatic sc_ways_t sc_lru_oldest(sc_lru_t lru, sc_ways_t candidates);
    sc_ways_t oldest;
    for (int unsigned a = 0; a < SC_WAYS; a++) begin
      oldest[a] = candidates[a];
      for (int unsigned b = 0; b < SC_WAYS; b++) begin
        if (!candidates[b]) begin
          continue;
        end
        if ((b < a) && !lru[sc_lru_pair(b, a)]) begin
          oldest[a] = 1'b0;
        end else if ((b > a) && lru[sc_lru_pair(a, b)]) begin
          oldest[a] = 1'b0;
        end
      end
    end
    return oldest;
  endfunction

  function automatic sc_way_t sc_way_encode(sc_ways_t ways);
    sc_way_t way;
    way = '0;
    for (int unsigned index = 0; index < SC_WAYS; index++) begin
      if (ways[index]) begin
        way = way | sc_way_t'(index);
      end
    end
    return way;
  endfunction

  // Banks holding two doublewords from word, only one for word 7
  function automatic sc_banks_t sc_pair_banks(sc_bank_t word);
    sc_banks_t banks;
    banks = '0;
    banks[word] = 1'b1;
    if (word != sc_bank_t'(SC_BANKS - 1)) begin
      banks[word+1'b1] = 1'b1;
    end
    return banks;
  endfunction

endpackage
