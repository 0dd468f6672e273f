[tasks]
prove_budget budget
prove_capacity capacity
faults_budget budget faults

[options]
~faults: mode prove
~faults: depth 4
faults: mode bmc
faults: depth 26

[engines]
~faults: smtbmc bitwuzla
faults: smtbmc --keep-going bitwuzla

[script]
budget: read_slang --no-implicit-memories --top cbt_mult_assign_formal -D CBT_FORMAL_NO_CAPACITY cbt_pkg.sv cbt_soft_pkg.sv cbt_mult_queue.sv cbt_mult_limit.sv cbt_mult_assign.sv cbt_mult_assign_formal.sv
capacity: read_slang --no-implicit-memories --top cbt_mult_assign_formal cbt_pkg.sv cbt_soft_pkg.sv cbt_mult_queue.sv cbt_mult_limit.sv cbt_mult_assign.sv cbt_mult_assign_formal.sv
prep -top cbt_mult_assign_formal

[files]
src/cbt_pkg.sv
src/cbt_soft_pkg.sv
src/cbt_mult_queue.sv
src/cbt_mult_limit.sv
src/cbt_mult_assign.sv
src/cbt_mult_assign_formal.sv
