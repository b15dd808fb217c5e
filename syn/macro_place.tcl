# =============================================================================
# macro_place.tcl : SRAM in the lower left corner
# =============================================================================
# The macro placer put the SRAM in a corner of the core in both builds, after
# minutes of clustering for this one macro. It is placed directly, one halo in
# from the core edge and with its pins facing the core.
place_macro -macro_name u_shadow.u_store.u_ram.u_macro \
  -location {60.42 62.68} -orientation MX
