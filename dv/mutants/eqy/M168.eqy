# M168 clamps the FIR output from value >= SAT_MAX on instead of value > SAT_MAX.
# At value == SAT_MAX both return the same word, so the proof shows the mutated FIR
# equal to the original at every register and output.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M168/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[strategy sat]
use sat
depth 1
