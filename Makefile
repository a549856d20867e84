# Lawndale-BF build targets.
SHELL := /bin/bash
export TMPDIR := /tmp

FILELIST := rtl/lbf.f
VLT      := rtl/lint/verilator.vlt
SIZES    := 128 16

.PHONY: all lint elab test regress synth formal mutants mutants-proofs clean

all: lint elab test

lint:
	@set -e; for n in $(SIZES); do \
	  echo "verilator -Wall, NUM_CHANNELS=$$n"; \
	  verilator --lint-only -Wall $(VLT) -f $(FILELIST) --top-module lbf_top -GNUM_CHANNELS=$$n; \
	  echo "slang, NUM_CHANNELS=$$n"; \
	  slang -q -f $(FILELIST) --top lbf_top -G NUM_CHANNELS=$$n; \
	done

elab:
	@mkdir -p build/elab
	@set -e; for n in $(SIZES); do \
	  echo "yosys elaboration, NUM_CHANNELS=$$n"; \
	  yosys -q -l build/elab/yosys_$$n.log -p "read_slang -f $(FILELIST) --top lbf_top -G NUM_CHANNELS=$$n; tcl syn/elab_checks.tcl"; \
	done

# Job counts for a shared budget (.ci/run), empty for the scripts' defaults.
TEST_JOBS   ?=
MUTANT_JOBS ?=

test:
	python3 dv/run.py $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

regress:
	python3 dv/run.py --list dv/tests.txt --list dv/regress.txt $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

# At most SYNTH_JOBS runs at once, the longest first, because a 128-channel run needs up
# to 6 GB. SYNTH_LAUNCH may name a command that starts each run (a machine-wide slot).
SYNTH_RUNS := top16:lbf_top:16 bfsum128:lbf_bfsum:128 apod128:lbf_apod:128 \
              delaygen128:lbf_delaygen:128 backend128:lbf_ddc:128 control128:lbf_control:128 \
              chbuf128:lbf_chbuf:128
SYNTH_JOBS ?= 3
SYNTH_LAUNCH ?=

synth:
	@printf '%s\n' $(SYNTH_RUNS) | tr ':' ' ' | \
	  xargs -P $(SYNTH_JOBS) -L 1 $(SYNTH_LAUNCH) syn/run.sh
	python3 syn/report.py build/syn $(foreach run,$(SYNTH_RUNS),$(firstword $(subst :, ,$(run))))

formal:
	@mkdir -p build/formal
	cd dv/unit/control/formal && sby -f -d $(CURDIR)/build/formal/control control.sby

mutants:
	python3 dv/mutants/mutants.py run $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS) --threads $(if $(filter 1 2,$(MUTANT_JOBS)),1,2))

# Proves every mutant of dv/mutants/eqy/ again and records the verdicts with the hashes of
# their input files in dv/mutants/eqy/proofs.tsv, which make mutants checks.
mutants-proofs:
	python3 dv/mutants/eqy/prove.py --record

clean:
	rm -rf build
