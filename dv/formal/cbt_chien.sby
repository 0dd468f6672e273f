[tasks]
prove
cover
faults no_helpers

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
faults: mode bmc
faults: vcd off
faults: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
faults: smtbmc bitwuzla

[script]
~no_helpers: read_slang --no-implicit-memories --top cbt_chien_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_gf_mul.sv cbt_gf_inv.sv cbt_fifo.sv cbt_ram_1r1w.sv cbt_chien.sv cbt_chien_formal.sv
no_helpers: read_slang -D CBT_FORMAL_NO_HELPERS --no-implicit-memories --top cbt_chien_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_gf_mul.sv cbt_gf_inv.sv cbt_fifo.sv cbt_ram_1r1w.sv cbt_chien.sv cbt_chien_formal.sv
cutpoint cbt_chien_formal/w:u_chien.lane_hit cbt_chien_formal/w:u_chien.lane_q*
prep -top cbt_chien_formal

[files]
src/cbt_pkg.sv
src/cbt_gf_pkg.sv
src/cbt_gf_mul.sv
src/cbt_gf_inv.sv
src/cbt_fifo.sv
src/cbt_ram_1r1w.sv
src/cbt_chien.sv
src/cbt_chien_formal.sv
