[tasks]
prove_buffer prove buffer
prove_order prove order_only
prove prove whole
bmc
cover cover
faults faults full_faults
faults_buffer faults buffer_faults
one_record one_record

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 18
faults: mode bmc
faults: depth 16
faults: vcd off
buffer_faults: depth 20
one_record: mode bmc
one_record: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
faults: smtbmc bitwuzla
one_record: smtbmc bitwuzla

[script]
buffer: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_ORDER -D CBT_FORMAL_NO_OUTPUT -D CBT_FORMAL_NO_RECORD_DATA cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
order_only: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_RECORD_DATA cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
whole: read_slang --no-implicit-memories --top cbt_out_dma_formal cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
bmc: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_HELPERS -D CBT_FORMAL_NO_ORDER -D CBT_FORMAL_NO_OUTPUT cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
cover: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_HELPERS cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
full_faults: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_HELPERS cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
buffer_faults: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_HELPERS -D CBT_FORMAL_NO_ORDER -D CBT_FORMAL_NO_OUTPUT -D CBT_FORMAL_NO_RECORD_DATA cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
one_record: read_slang --no-implicit-memories --top cbt_out_dma_formal -D CBT_FORMAL_NO_HELPERS -D CBT_FORMAL_NO_ORDER -D CBT_FORMAL_NO_OUTPUT -D CBT_FORMAL_NO_RECORD_DATA -D CBT_FORMAL_ONE_RECORD cbt_pkg.sv cbt_fifo.sv cbt_reg_slice.sv cbt_ram_1r1w.sv cbt_dma_pack.sv cbt_ext_pack.sv cbt_ext_queue.sv cbt_seq_window.sv cbt_out_dma.sv cbt_out_dma_formal.sv
prep -top cbt_out_dma_formal

[files]
src/cbt_pkg.sv
src/cbt_fifo.sv
src/cbt_reg_slice.sv
src/cbt_ram_1r1w.sv
src/cbt_dma_pack.sv
src/cbt_ext_pack.sv
src/cbt_ext_queue.sv
src/cbt_seq_window.sv
src/cbt_out_dma.sv
src/cbt_out_dma_formal.sv
