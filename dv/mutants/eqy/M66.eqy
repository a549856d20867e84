# M66 is the same fault on the same line as M63. Its row was drawn on the output register
# loop of an earlier window, whose job the window selection loop now does. The extra pass
# for k = WINDOW_LEN writes window_o[8], past the end of the output, and its read of span
# feeds only that write, so the mutant is equivalent by the language rules. read_slang
# drops the write, so the copy needs no edit here.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_chbuf_window.sv --top lbf_chbuf_window
prep -top lbf_chbuf_window
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M66/lbf_chbuf_window.sv --top lbf_chbuf_window
prep -top lbf_chbuf_window
memory_map
flatten

[strategy sat]
use sat
depth 1
