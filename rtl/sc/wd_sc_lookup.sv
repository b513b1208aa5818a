// ============================================================================
// wd_sc_lookup.sv  Stack-cache tag compare of one line
// ============================================================================

module wd_sc_lookup
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input  line_addr_t                                       req_lookup_line,
    input  sc_types#(SETS)::sc_tag_t [SETS-1:0][SC_WAYS-1:0] tags_lookup_tag,
    input  wd_mesi_e                 [SETS-1:0][SC_WAYS-1:0] tags_lookup_state,
    output sc_lookup_t                                       lookup_req_result
);

  typedef sc_types#(SETS) sc_types_t;
  typedef sc_types#(SETS)::sc_set_t sc_set_t;
  typedef sc_types#(SETS)::sc_tag_t sc_tag_t;

  sc_set_t  set;
  sc_tag_t  tag;
  sc_ways_t hit_ways;
  wd_mesi_e state;

  assign set = sc_types_t::sc_line_set(req_lookup_line);
  assign tag = sc_types_t::sc_line_tag(req_lookup_line);

  // Way compare
  always_comb begin
    for (int way = 0; way < SC_WAYS; way++) begin
      hit_ways[way] = (tags_lookup_state[set][way] != MESI_I) && (tags_lookup_tag[set][way] == tag);
    end
  end

  // State of the hit way
  always_comb begin
    state = MESI_I;
    for (int way = 0; way < SC_WAYS; way++) begin
      if (hit_ways[way]) begin
        state = wd_mesi_e'(state | tags_lookup_state[set][way]);
      end
    end
  end

  assign lookup_req_result.hit   = |hit_ways;
  assign lookup_req_result.way   = sc_way_encode(hit_ways);
  assign lookup_req_result.state = state;

endmodule
