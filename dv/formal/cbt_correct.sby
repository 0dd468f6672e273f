[tasks]
prove
cover
faults no_helpers

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8
faults: mode bmc
faults: vcd off
faults: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
faults: smtbmc bitwuzla

[script]
~no_helpers: read_slang --no-implicit-memories --top cbt_correct_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_sp.sv cbt_ram_1r1w.sv cbt_hard_buf.sv cbt_gf_mul.sv cbt_extrinsic.sv cbt_correct_decide.sv cbt_correct.sv cbt_correct_formal.sv
no_helpers: read_slang -D CBT_FORMAL_NO_HELPERS --no-implicit-memories --top cbt_correct_formal cbt_pkg.sv cbt_gf_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_sp.sv cbt_ram_1r1w.sv cbt_hard_buf.sv cbt_gf_mul.sv cbt_extrinsic.sv cbt_correct_decide.sv cbt_correct.sv cbt_correct_formal.sv
prep -top cbt_correct_formal

[files]
src/cbt_pkg.sv
src/cbt_gf_pkg.sv
src/cbt_fifo.sv
src/cbt_reg_slice.sv
src/cbt_ram_sp.sv
src/cbt_ram_1r1w.sv
src/cbt_hard_buf.sv
src/cbt_gf_mul.sv
src/cbt_extrinsic.sv
src/cbt_correct_decide.sv
src/cbt_correct.sv
src/cbt_correct_formal.sv
