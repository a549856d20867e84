# M65 runs the window selection loop of the channel window once more, for k = WINDOW_LEN.
# That pass reads span at start + 8, which is past the end of span when start is 16 or
# more, and writes window_o[8], past the end of the output. A write past the end of an
# array is ignored in SystemVerilog, and the read feeds only that write, so the mutant is
# equivalent by the language rules. The gate copy guards the loop body with the array
# bound, which is what the language rule says, so the proof does not rest on how the
# front end treats the write. The output is left at its size, so that its elements keep
# their bits.
#
# Verilator maps the write onto window_o[0], which the unit test sees, so the mutant is
# killed in simulation although the language and read_slang drop the write.
#
# The proof reads the window of channel index 0. INDEX changes only the mapping of the
# rows onto span, not the loop.
#! gate window_o[k] = hit_q ? span[OFFSET_W'(start+OFFSET_W'(k))] : '0; => if (k < WINDOW_LEN) window_o[k] = hit_q ? span[OFFSET_W'(start+OFFSET_W'(k))] : '0;

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_chbuf_window.sv --top lbf_chbuf_window
prep -top lbf_chbuf_window
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M65/lbf_chbuf_window.sv --top lbf_chbuf_window
prep -top lbf_chbuf_window
memory_map
flatten

[strategy sat]
use sat
depth 1
