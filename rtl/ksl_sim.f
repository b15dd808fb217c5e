rtl/sim/RM_IHPSG13_1P_64x64_c2_bm_bist.v
