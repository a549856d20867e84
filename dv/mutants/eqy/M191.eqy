# M191 runs the stage 3 loop of the aperture start once more, for j = 2. That pass reads
# distance[2] and writes s3_outside_q[2] and s3_rem_q[2], all past the array ends. A write
# past the end of an array is ignored in SystemVerilog, and the read feeds only those
# writes, so the mutant is equivalent by the language rules. Yosys maps such a write onto
# another element, so the gate copy declares the three arrays one element larger and
# passes only elements 0 and 1 on to the divider, as the original does. No other line
# reads the extra elements.
#
# The proof reads the aperture start alone at 8 channels, which does not change the loop.
#! gate logic [SCALED_DIST_W-1:0] s3_rem_q[2]; => logic [SCALED_DIST_W-1:0] s3_rem_q[3];
#! gate logic [1:0] s3_outside_q; => logic [2:0] s3_outside_q;
#! gate logic [AP_RES_W-1:0] distance[2]; => logic [AP_RES_W-1:0] distance[3];
#! gate assign div_rem_q[0] = s3_rem_q; => assign div_rem_q[0] = s3_rem_q[0:1];
#! gate assign div_outside_q[0] = s3_outside_q; => assign div_outside_q[0] = s3_outside_q[1:0];
#
# distance is left unmatched, because the larger array places its elements at other bits
# of the flattened net, and its logic falls into the partitions of the registers it feeds.

[gold]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_apod_pkg.sv rtl/lbf_apod_init.sv --top lbf_apod_init
prep -top lbf_apod_init
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_apod_pkg.sv build/mutants/eqy/M191/lbf_apod_init.sv --top lbf_apod_init
prep -top lbf_apod_init
memory_map
flatten

[match *]
gold-nomatch distance*
gate-nomatch distance*

[strategy sat]
use sat
depth 1
