# =============================================================================
# elab_triple.ys : structural checks of the triple build
# =============================================================================
read_slang --std 1364-2005 -D KSL_ASIC -I rtl/include -f rtl/ksl_triple.f syn/ksl_blackbox.v --top ksl_triple_top
hierarchy -check -top ksl_triple_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
