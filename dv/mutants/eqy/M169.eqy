# M169 clamps the FIR output from value <= SAT_MIN on instead of value < SAT_MIN.
# At value == SAT_MIN both return the same word, so the proof shows the mutated FIR
# equal to the original at every register and output.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M169/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[strategy sat]
use sat
depth 1
