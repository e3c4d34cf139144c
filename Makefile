# Mudflat-LSU build, check and test targets.

BUILDS  := large small
PYTHON  ?= python3
JOBS    ?= $(shell nproc)
export TMPDIR ?= /tmp

VERILATOR_LINT := verilator --lint-only -Wall --top-module mfl_lsu lint/verilator.vlt

.PHONY: lint elab test model synth clean

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR_LINT) -f rtl/mfl_lsu_$$build.f; \
	  echo "lint: slang $$build"; \
	  slang --top mfl_lsu -Werror -f rtl/mfl_lsu_$$build.f; \
	done

elab:
	@set -e; mkdir -p build/elab; for build in $(BUILDS); do \
	  echo "elab: yosys $$build"; \
	  sed "s/@BUILD@/$$build/" syn/elab.ys.in > build/elab/$$build.ys; \
	  yosys -q -l build/elab/$$build.log -s build/elab/$$build.ys; \
	done

test:
	$(PYTHON) -m pytest -q -n $(JOBS) dv

model:
	bash model/run.sh

clean:
	rm -rf build
