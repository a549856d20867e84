# Lawndale-BF build targets.
SHELL := /bin/bash
export TMPDIR := /tmp

FILELIST := rtl/lbf.f
VLT      := rtl/lint/verilator.vlt
SIZES    := 128 16

.PHONY: all lint elab test regress synth formal mutants clean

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

test:
	python3 dv/run.py

regress:
	python3 dv/run.py --list dv/tests.txt --list dv/regress.txt
# One run at a time: the 128-channel runs need several GB each.
SYNTH_RUNS := chbuf128:lbf_chbuf:128 delaygen128:lbf_delaygen:128 apod128:lbf_apod:128 \
              bfsum128:lbf_bfsum:128 control128:lbf_control:128 top16:lbf_top:16

synth:
	@set -e; for run in $(SYNTH_RUNS); do \
	  IFS=: read -r name top channels <<< "$$run"; \
	  syn/run.sh $$name $$top $$channels; \
	done
	python3 syn/report.py build/syn $(foreach run,$(SYNTH_RUNS),$(firstword $(subst :, ,$(run))))

formal:
	@mkdir -p build/formal
	cd dv/unit/control/formal && sby -f -d $(CURDIR)/build/formal/control control.sby

mutants:
	python3 dv/mutants/mutants.py run

clean:
	rm -rf build
