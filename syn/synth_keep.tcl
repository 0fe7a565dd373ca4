# Hierarchy kept through synthesis
# Every unit and its larger blocks stay modules of their own, so abc maps
# each one separately instead of the whole engine as one netlist. The small
# shared blocks are flattened into their users. sn_spm_arb goes into sn_spm
# as well, because its clients tie off many request fields and the hold
# flops of those fields can only be dropped where the constants reach them.
setattr -mod -set keep_hierarchy 1 sn_* \
  {sn_fifo$*} %d {sn_ram_sp$*} %d {sn_ram_tp$*} %d {sn_rnd_pow2$*} %d \
  {sn_rnd_div127$*} %d {sn_spm_bank$*} %d {sn_dma_arb$*} %d {sn_spm_arb$*} %d
tee -q -o $::env(REPORTS_DIR)/synth_keep.txt select -list-mod =A:keep_hierarchy
