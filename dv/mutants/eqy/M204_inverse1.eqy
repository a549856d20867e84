# M204 saturates at the negative limit from value <= SAT_MIN on instead of value < SAT_MIN.
# At value == SAT_MIN both return the same word, so the proof shows the mutated lbf_fft
# (INVERSE = 1) equal to the original at every register and output.
#
# The butterfly stages and the RAMs are kept as black boxes with the same instances on
# both sides, because the changed line only reads the last stage output.

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_fft_twiddle_pkg.sv rtl/lbf_fft_delay.sv rtl/lbf_fft_shuffle.sv rtl/lbf_fft_rotator.sv rtl/lbf_fft_stage.sv rtl/lbf_fft.sv --top lbf_fft -G INVERSE=1
hierarchy -top lbf_fft
blackbox lbf_fft_stage$* lbf_sram_2p$*
prep -top lbf_fft
flatten

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_fft_twiddle_pkg.sv rtl/lbf_fft_delay.sv rtl/lbf_fft_shuffle.sv rtl/lbf_fft_rotator.sv rtl/lbf_fft_stage.sv build/mutants/eqy/M204/lbf_fft.sv --top lbf_fft -G INVERSE=1
hierarchy -top lbf_fft
blackbox lbf_fft_stage$* lbf_sram_2p$*
prep -top lbf_fft
flatten

[strategy sat]
use sat
depth 1
