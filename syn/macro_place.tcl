# =============================================================================
# macro_place.tcl : SRAM on the bottom edge of the core
# =============================================================================
# The macro placer put the SRAM in a corner of the core in both builds, after
# minutes of clustering for this one macro. It is placed directly, with its
# pins facing the core. It sits on the core's bottom edge, because cells
# placed in a channel below it reach the rest of the core only around its
# ends: one halo of channel gave the ECC decode of the SRAM read wires of up
# to 0.15 pF and a setup violation after global routing.
place_macro -macro_name u_shadow.u_store.u_ram.u_macro \
  -location {60.48 22.68} -orientation MX
