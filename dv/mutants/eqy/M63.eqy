# M63 runs the window rotation loop once more, to k = WINDOW_LEN. That pass writes
# window_d past its end, which is dropped, so the proof shows the mutated
# lbf_chbuf_window equal to the original at every register and output.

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
