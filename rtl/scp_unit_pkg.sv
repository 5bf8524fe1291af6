package scp_unit_pkg;

  import scp_pkg::*;

  // log2 of the elements in one eg
  function automatic logic [2:0] elems_log2(sew_e sew);
    case (sew)
      SEW8: return 3'd5;
      SEW16: return 3'd4;
      default: return 3'd3;
    endcase
  endfunction

  // the scalar operand in every element at sew
  function automatic eg_data_t replicate(logic [XLEN-1:0] value, sew_e sew);
    case (sew)
      SEW8: return {(DLEN / 8) {value[7:0]}};
      SEW16: return {(DLEN / 16) {value[15:0]}};
      default: return {(DLEN / 32) {value}};
    endcase
  endfunction

  // one flag per element, spread over every byte of its element
  function automatic eg_data_t spread_flags(logic [DLEN_B-1:0] flags, sew_e sew);
    eg_data_t out;
    for (int b = 0; b < DLEN_B; b++) begin
      case (sew)
        SEW8: out[8*b+:8] = {8{flags[b]}};
        SEW16: out[8*b+:8] = {8{flags[b/2]}};
        default: out[8*b+:8] = {8{flags[b/4]}};
      endcase
    end
    return out;
  endfunction

  // rounding increment under vxrm from the lowest kept bit, the first dropped bit and the rest
  function automatic logic round_increment(vxrm_e vxrm, logic lsb, logic half, logic sticky);
    case (vxrm)
      VXRM_RNU: return half;
      VXRM_RNE: return half && (sticky || lsb);
      VXRM_RDN: return 1'b0;
      default:  return !lsb && (half || sticky);
    endcase
  endfunction

endpackage
