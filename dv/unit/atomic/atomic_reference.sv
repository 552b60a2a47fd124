package atomic_reference;
  import bxw_pkg::*;

  // ieee binary32 addition of the host, every nan made canonical
  import "DPI-C" function int unsigned host_fadd(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int host_float_usable();
  import "DPI-C" function int host_fadd_kind(
    input int unsigned a,
    input int unsigned b
  );

  // integer reference, written per size with the language's own types
  function automatic bit reference32(amo_op_e kind, int unsigned value, int unsigned argument,
                                     int unsigned expected, output int unsigned result);
    int signed_value;
    int signed_argument;
    signed_value = value;
    signed_argument = argument;
    result = value;
    case (kind)
      AmoAdd:  result = value + argument;
      AmoMin:  result = signed_value < signed_argument ? value : argument;
      AmoMax:  result = signed_value > signed_argument ? value : argument;
      AmoMinU: result = value < argument ? value : argument;
      AmoMaxU: result = value > argument ? value : argument;
      AmoAnd:  result = value & argument;
      AmoOr:   result = value | argument;
      AmoXor:  result = value ^ argument;
      AmoExch: result = argument;
      AmoCas: begin
        if (value != expected) return 0;
        result = argument;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic bit reference64(amo_op_e kind, longint unsigned value,
                                     longint unsigned argument, longint unsigned expected,
                                     output longint unsigned result);
    longint signed_value;
    longint signed_argument;
    signed_value = value;
    signed_argument = argument;
    result = value;
    case (kind)
      AmoAdd:  result = value + argument;
      AmoMin:  result = signed_value < signed_argument ? value : argument;
      AmoMax:  result = signed_value > signed_argument ? value : argument;
      AmoMinU: result = value < argument ? value : argument;
      AmoMaxU: result = value > argument ? value : argument;
      AmoAnd:  result = value & argument;
      AmoOr:   result = value | argument;
      AmoXor:  result = value ^ argument;
      AmoExch: result = argument;
      AmoCas: begin
        if (value != expected) return 0;
        result = argument;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

endpackage
