// ============================================================================
// wd_model_atomic.svh  AMO, LR and SC results and reservation
// ============================================================================

class wd_model_atomic;

  localparam int LOAD_MISALIGNED    = 4;
  localparam int LOAD_ACCESS_FAULT  = 5;
  localparam int STORE_MISALIGNED   = 6;
  localparam int STORE_ACCESS_FAULT = 7;
  localparam int LOAD_PAGE_FAULT    = 13;
  localparam int STORE_PAGE_FAULT   = 15;

  // Exceptions an atomic raises before it reaches the data cache
  typedef enum int {
    FAULT_MISALIGNED,
    FAULT_ACCESS,
    FAULT_PAGE
  } wd_model_fault_e;

  // One reservation, by physical line. Callers pass the physical location of
  // the access, so two virtual lines of one physical line share it.
  bit          reserved;
  logic [63:0] reserved_line;

  static function logic [63:0] extend(logic [63:0] raw, int size, bit is_signed);
    case (size)
      0: return is_signed ? {{56{raw[7]}}, raw[7:0]} : {56'h0, raw[7:0]};
      1: return is_signed ? {{48{raw[15]}}, raw[15:0]} : {48'h0, raw[15:0]};
      2: return is_signed ? {{32{raw[31]}}, raw[31:0]} : {32'h0, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  // Value an AMO writes back. A word AMO compares the sign-extended low words
  // for min and max and the zero-extended ones for minu and maxu.
  static function logic [63:0] amo_value(string op, logic [63:0] raw, logic [63:0] operand,
                                         int size);
    logic [63:0] old = extend(raw, size, 1);
    logic [63:0] value = extend(operand, size, 1);
    logic [63:0] old_unsigned = extend(raw, size, 0);
    logic [63:0] value_unsigned = extend(operand, size, 0);
    case (op)
      "amoswap": return value;
      "amoadd":  return old + value;
      "amoxor":  return old ^ value;
      "amoand":  return old & value;
      "amoor":   return old | value;
      "amomin":  return $signed(old) < $signed(value) ? old : value;
      "amomax":  return $signed(old) > $signed(value) ? old : value;
      "amominu": return old_unsigned < value_unsigned ? old : value;
      default:   return old_unsigned > value_unsigned ? old : value;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------

  function void load_reserved(logic [63:0] address);
    reserved = 1;
    reserved_line = {address[63:6], 6'h00};
  endfunction

  // Every SC ends the reservation, and succeeds only inside its line
  function bit store_conditional(logic [63:0] address);
    bit success = reserved && reserved_line == {address[63:6], 6'h00};
    reserved = 0;
    return success;
  endfunction

  // --------------------------------------------------------------------------
  // Faults
  // --------------------------------------------------------------------------

  // A misaligned atomic, one to non-cacheable memory or outside the physical
  // address space, or one whose translation faults performs nothing and
  // leaves the reservation as it was. LR takes the load cause of its kind,
  // AMO and SC the store cause.
  function int address_fault(string klass, wd_model_fault_e kind);
    bit is_load = klass == "lr";
    case (kind)
      FAULT_MISALIGNED: return is_load ? LOAD_MISALIGNED : STORE_MISALIGNED;
      FAULT_ACCESS:     return is_load ? LOAD_ACCESS_FAULT : STORE_ACCESS_FAULT;
      default:          return is_load ? LOAD_PAGE_FAULT : STORE_PAGE_FAULT;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // L2 error on the fill of an atomic
  // --------------------------------------------------------------------------

  // The atomic traps with tval the virtual address, writes nothing and
  // clears the reservation. LR takes a load access fault, AMO and SC a store
  // access fault.
  function int l2_error(string klass);
    reserved = 0;
    return klass == "lr" ? LOAD_ACCESS_FAULT : STORE_ACCESS_FAULT;
  endfunction

endclass
