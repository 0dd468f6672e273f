[tasks]
bmc_n3_eta1 n3_eta1 free_stall
reach_n3_eta1 n3_eta1 reach
bmc_n3_eta1_first_word n3_eta1 first_word
prove_n3_eta1_first_word n3_eta1 first_word pdr
prove_n3_eta1 n3_eta1 free_stall pdr

[options]
~pdr: mode bmc
~pdr: depth 140
pdr: mode prove
prove_n3_eta1: timeout 1200
prove_n3_eta1_first_word: timeout 2700

[engines]
~pdr: abc bmc3
pdr: abc pdr

[script]
free_stall: read_slang --no-implicit-memories -G N=3 -G K=1 -G ETA=1 --top cbt_tp_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_tp_pkg.sv cbt_gf_mul.sv cbt_gf_inv.sv cbt_ram_sp.sv cbt_ram_1r1w.sv cbt_fifo.sv cbt_kes_pe.sv cbt_kes.sv cbt_chien.sv cbt_extrinsic.sv cbt_tp_load.sv cbt_tp_delta.sv cbt_tp_patterns.sv cbt_tp_collect.sv cbt_tp_release.sv cbt_tp.sv cbt_tp_formal.sv
first_word: read_slang -D CBT_FORMAL_NO_STALL -D CBT_FORMAL_FIRST_WORD --no-implicit-memories -G N=3 -G K=1 -G ETA=1 --top cbt_tp_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_tp_pkg.sv cbt_gf_mul.sv cbt_gf_inv.sv cbt_ram_sp.sv cbt_ram_1r1w.sv cbt_fifo.sv cbt_kes_pe.sv cbt_kes.sv cbt_chien.sv cbt_extrinsic.sv cbt_tp_load.sv cbt_tp_delta.sv cbt_tp_patterns.sv cbt_tp_collect.sv cbt_tp_release.sv cbt_tp.sv cbt_tp_formal.sv
reach: read_slang -D CBT_FORMAL_REACH --no-implicit-memories -G N=3 -G K=1 -G ETA=1 --top cbt_tp_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_tp_pkg.sv cbt_gf_mul.sv cbt_gf_inv.sv cbt_ram_sp.sv cbt_ram_1r1w.sv cbt_fifo.sv cbt_kes_pe.sv cbt_kes.sv cbt_chien.sv cbt_extrinsic.sv cbt_tp_load.sv cbt_tp_delta.sv cbt_tp_patterns.sv cbt_tp_collect.sv cbt_tp_release.sv cbt_tp.sv cbt_tp_formal.sv
cutpoint cbt_tp_formal/w:*.product_out cbt_tp_formal/w:*.out_inverse cbt_tp_formal/w:*u_ram.read_word_q
cutpoint cbt_tp_formal/w:u_tp.u_patterns.kes_chien_locator cbt_tp_formal/w:u_tp.u_patterns.kes_chien_evaluator cbt_tp_formal/w:u_tp.u_patterns.kes_chien_syndromes cbt_tp_formal/w:u_tp.u_patterns.kes_chien_length cbt_tp_formal/w:u_tp.u_patterns.kes_chien_erasures
cutpoint cbt_tp_formal/w:*u_chien.lane_hit cbt_tp_formal/w:*u_chien.lane_q* cbt_tp_formal/w:u_tp.u_collect.signature_q*
cutpoint cbt_tp_formal/w:u_tp.u_collect.metric_acc_q cbt_tp_formal/w:u_tp.u_collect.metric_s4
prep -top cbt_tp_formal
opt_clean -purge

[files]
src/cbt_pkg.sv
src/cbt_gf_pkg.sv
src/cbt_tp_pkg.sv
src/cbt_gf_mul.sv
src/cbt_gf_inv.sv
src/cbt_ram_sp.sv
src/cbt_ram_1r1w.sv
src/cbt_fifo.sv
src/cbt_kes_pe.sv
src/cbt_kes.sv
src/cbt_chien.sv
src/cbt_extrinsic.sv
src/cbt_tp_load.sv
src/cbt_tp_delta.sv
src/cbt_tp_patterns.sv
src/cbt_tp_collect.sv
src/cbt_tp_release.sv
src/cbt_tp.sv
src/cbt_tp_formal.sv
