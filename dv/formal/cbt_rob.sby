[tasks]
prove_depth2 prove depth2
prove_depth4 prove depth4
prove_depth8 prove depth8
cover_depth4 cover depth4
faults_depth4 faults

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
faults: mode bmc
faults: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices
faults: smtbmc --keep-going yices

[script]
depth2: read_slang --no-implicit-memories --top cbt_rob_formal -G DEPTH=2 cbt_pkg.sv cbt_rob.sv cbt_rob_formal.sv
depth4: read_slang --no-implicit-memories --top cbt_rob_formal -G DEPTH=4 cbt_pkg.sv cbt_rob.sv cbt_rob_formal.sv
depth8: read_slang --no-implicit-memories --top cbt_rob_formal -G DEPTH=8 cbt_pkg.sv cbt_rob.sv cbt_rob_formal.sv
faults: read_slang --no-implicit-memories --top cbt_rob_formal -G DEPTH=4 -D CBT_FORMAL_NO_HELPERS cbt_pkg.sv cbt_rob.sv cbt_rob_formal.sv
prep -top cbt_rob_formal

[files]
src/cbt_pkg.sv
src/cbt_rob.sv
src/cbt_rob_formal.sv
