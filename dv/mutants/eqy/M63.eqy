# M63 runs the window selection loop once more, for k = WINDOW_LEN. That pass reads span
# at start + 8, which lies past the end of span for some starts, and writes window_o[8],
# past the end of the output. A write past the end of an array is ignored in
# SystemVerilog, and the read feeds only that write, so the mutant is equivalent by the
# language rules. The index of that write is a constant once the loop is unrolled, and
# read_slang drops it as the language says, so the copy needs no edit here. A deliberate
# test bug that adds the wrapped write to window_o[0] fails on that output.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_chbuf_window.sv --top lbf_chbuf_window
prep -top lbf_chbuf_window
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M63/lbf_chbuf_window.sv --top lbf_chbuf_window
prep -top lbf_chbuf_window
memory_map
flatten

[strategy sat]
use sat
depth 1
