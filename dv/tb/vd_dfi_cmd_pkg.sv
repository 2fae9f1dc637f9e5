// =============================================================================
// vd_dfi_cmd_pkg.sv : DDR4 command decode of the DFI command bus
// =============================================================================

package vd_dfi_cmd_pkg;

  import vd_pkg::*;
  import vd_dfi_pkg::*;

  // Command of one phase, whatever its chip selects
  function automatic cmd_e decode_cmd(input dfi_cmd_t bus);
    if (!bus.act_n) return CmdAct;
    case (bus.address[16:14])
      3'b000:  return CmdMrs;
      3'b001:  return CmdRef;
      3'b010:  return bus.address[10] ? CmdPrea : CmdPre;
      3'b100:  return CmdWr;
      3'b101:  return CmdRd;
      3'b110:  return bus.address[10] ? CmdZqcl : CmdZqcs;
      default: return CmdNop;
    endcase
  endfunction

endpackage
