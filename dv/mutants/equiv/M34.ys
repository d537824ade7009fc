# ============================================================================
# M34.ys : XGMII receive sequence reset value, equal to the design
# ============================================================================
# gate: rtl/mac/lq_mac_xgmii_rx.v
# The sequence register itself is left unmatched, because the two copies
# hold different values from reset until the first clock edge. Its view
# through link_ready is matched instead. The guard holds link_ready low in
# the reset state and for at least 16 edges after it, so every matched pair
# agrees in the reset state and induction carries it on.
read_slang -I @ROOT@/rtl/include --top lq_m34_original --top lq_m34_mutant @ROOT@/rtl/common/lq_sync_bit.v @ROOT@/rtl/common/lq_cdc_guard.v @ROOT@/rtl/mac/lq_mac_crc8.v @ROOT@/rtl/mac/lq_mac_xgmii_rx.v @GATE@/lq_mac_xgmii_rx.v @ROOT@/dv/mutants/equiv/M34_pair.sv
proc
opt_clean
async2sync
equiv_make -blacklist @ROOT@/dv/mutants/equiv/M34.unmatched lq_m34_original lq_m34_mutant equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
