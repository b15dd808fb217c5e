// =============================================================================
// ksl_field_lsb.vh : first bundle bit of each compared field
// =============================================================================
// Included inside a module body. Field f occupies bundle bits
// [field_lsb(f+1)-1 : field_lsb(f)], because the field index follows the
// bundle order exactly.
function integer field_lsb;
  input integer index;
  begin
    case (index)
      0:       field_lsb = `KSL_CO_I_ARVALID;
      1:       field_lsb = `KSL_CO_I_ARID;
      2:       field_lsb = `KSL_CO_I_ARADDR;
      3:       field_lsb = `KSL_CO_I_ARLEN;
      4:       field_lsb = `KSL_CO_I_ARSIZE;
      5:       field_lsb = `KSL_CO_I_ARBURST;
      6:       field_lsb = `KSL_CO_I_ARLOCK;
      7:       field_lsb = `KSL_CO_I_ARCACHE;
      8:       field_lsb = `KSL_CO_I_ARPROT;
      9:       field_lsb = `KSL_CO_I_RREADY;
      10:      field_lsb = `KSL_CO_D_AWVALID;
      11:      field_lsb = `KSL_CO_D_AWID;
      12:      field_lsb = `KSL_CO_D_AWADDR;
      13:      field_lsb = `KSL_CO_D_AWLEN;
      14:      field_lsb = `KSL_CO_D_AWSIZE;
      15:      field_lsb = `KSL_CO_D_AWBURST;
      16:      field_lsb = `KSL_CO_D_AWLOCK;
      17:      field_lsb = `KSL_CO_D_AWCACHE;
      18:      field_lsb = `KSL_CO_D_AWPROT;
      19:      field_lsb = `KSL_CO_D_WVALID;
      20:      field_lsb = `KSL_CO_D_WDATA;
      21:      field_lsb = `KSL_CO_D_WSTRB;
      22:      field_lsb = `KSL_CO_D_WLAST;
      23:      field_lsb = `KSL_CO_D_BREADY;
      24:      field_lsb = `KSL_CO_D_ARVALID;
      25:      field_lsb = `KSL_CO_D_ARID;
      26:      field_lsb = `KSL_CO_D_ARADDR;
      27:      field_lsb = `KSL_CO_D_ARLEN;
      28:      field_lsb = `KSL_CO_D_ARSIZE;
      29:      field_lsb = `KSL_CO_D_ARBURST;
      30:      field_lsb = `KSL_CO_D_ARLOCK;
      31:      field_lsb = `KSL_CO_D_ARCACHE;
      32:      field_lsb = `KSL_CO_D_ARPROT;
      33:      field_lsb = `KSL_CO_D_RREADY;
      34:      field_lsb = `KSL_CO_R_VALID;
      35:      field_lsb = `KSL_CO_R_PC;
      36:      field_lsb = `KSL_CO_R_INSN;
      37:      field_lsb = `KSL_CO_R_RD_ADDR;
      38:      field_lsb = `KSL_CO_R_RD_DATA;
      39:      field_lsb = `KSL_CO_R_CSR_WE;
      40:      field_lsb = `KSL_CO_R_CSR_ADDR;
      41:      field_lsb = `KSL_CO_R_CSR_DATA;
      42:      field_lsb = `KSL_CO_R_TRAP;
      43:      field_lsb = `KSL_CO_R_CAUSE;
      44:      field_lsb = `KSL_CO_HALT_ACK;
      default: field_lsb = `KSL_CO_W;
    endcase
  end
endfunction
