# M49 runs the row loop of the table read once more, for i = ROW_WORDS. That pass writes
# table_row[128 +: 32], past the end of the 128-bit row, from an element that is in range
# (the 2-bit word index wraps to 0). A write to bits past the end of a vector is ignored in
# SystemVerilog, so the mutant is equivalent by the language rules. The gate copy declares
# the row one word wider, so that the write lands in bits that only the truncating
# assignment to table_row_q sees, and the proof shows the copy equal to the original at
# every register and output.
#
# The proof reads the bank at 8 channels, the smallest legal size, which does not change
# the row loop. The RAM wrappers are black boxes on both sides, so their inputs are
# compared as outputs and their read data are free.
#! gate logic [ROW_W-1:0] table_row; => logic [ROW_W+31:0] table_row;

[gold]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_control_pkg.sv rtl/lbf_sram_1p.sv rtl/lbf_sram_2p.sv rtl/lbf_crc32.sv rtl/lbf_control_crc.sv rtl/lbf_cfgbank.sv --blackboxed-module lbf_sram_1p --blackboxed-module lbf_sram_2p --top lbf_cfgbank
prep -top lbf_cfgbank
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_control_pkg.sv rtl/lbf_sram_1p.sv rtl/lbf_sram_2p.sv rtl/lbf_crc32.sv rtl/lbf_control_crc.sv build/mutants/eqy/M49/lbf_cfgbank.sv --blackboxed-module lbf_sram_1p --blackboxed-module lbf_sram_2p --top lbf_cfgbank
prep -top lbf_cfgbank
memory_map
flatten

[strategy sat]
use sat
depth 1
