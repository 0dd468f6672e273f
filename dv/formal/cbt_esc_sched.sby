[tasks]
prove
cover
faults

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14
faults: mode bmc
faults: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
faults: smtbmc --keep-going bitwuzla

[script]
prove: read_slang --no-implicit-memories -G QUEUE_DEPTH=8 --top cbt_esc_sched_formal cbt_pkg.sv cbt_tp_pkg.sv cbt_esc_sched.sv cbt_esc_sched_formal.sv
cover: read_slang --no-implicit-memories -G QUEUE_DEPTH=8 --top cbt_esc_sched_formal cbt_pkg.sv cbt_tp_pkg.sv cbt_esc_sched.sv cbt_esc_sched_formal.sv
faults: read_slang --no-implicit-memories --top cbt_esc_sched_formal cbt_pkg.sv cbt_tp_pkg.sv cbt_esc_sched.sv cbt_esc_sched_formal.sv
prep -top cbt_esc_sched_formal

[files]
src/cbt_pkg.sv
src/cbt_tp_pkg.sv
src/cbt_esc_sched.sv
src/cbt_esc_sched_formal.sv
