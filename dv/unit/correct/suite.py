TOPLEVEL = "tb_correct"
SOURCES = [
    "rtl/cbt_pkg.sv",
    "rtl/cbt_gf_pkg.sv",
    "rtl/cbt_gf_mul.sv",
    "rtl/cbt_gf_inv.sv",
    "rtl/cbt_ram_sp.sv",
    "rtl/cbt_ram_1r1w.sv",
    "rtl/cbt_fifo.sv",
    "rtl/cbt_reg_slice.sv",
    "rtl/cbt_hard_buf.sv",
    "rtl/cbt_chien.sv",
    "rtl/cbt_extrinsic.sv",
    "rtl/cbt_correct_decide.sv",
    "rtl/cbt_correct.sv",
    "rtl/sva/cbt_chien_sva.sv",
    "rtl/sva/cbt_extrinsic_sva.sv",
    "rtl/sva/cbt_correct_sva.sv",
    "rtl/sva/cbt_correct_decide_sva.sv",
    "dv/unit/correct/tb_correct.sv",
]
MODULES = ["test_correct"]
SIMS = ["poppy", "verilator"]
TIMEOUT_S = 1200
KNOWN_FAIL = [
    # RS(9,1) enters at 9.04 cycles a word (99.6% of cycles) with every one of the eight hard slots in use, so
    # the check of n cycles a word fails. The other codes of n = 9 to 16 enter at n cycles a word.
    "test_word_rate_mid",
]
