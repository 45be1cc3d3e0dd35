SHELL := /bin/bash
export TMPDIR := /tmp

# compiler cache through verilator's own hook, so that mutant builds skip the runtime library
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

# builds that hold whole slices convert one at a time, in lint, test and mutants alike, because the
# largest of them take several GB; their Yosys elaborations (kmr_top about 10 GB) take a lock of their
# own, so that one of each can run at once. Every check runs on a token of RUN_POOL when one is shared.
export RUN_BIG_LOCK ?= $(CURDIR)/build/big.lock
job = dv/bin/job $(if $(filter kmr_slice kmr_top,$(1)),--big)
elab_job = RUN_BIG_LOCK=$(RUN_BIG_LOCK).elab $(call job,$(1))

# the whole-slice builds go first, because they take longest
BIG_BUILDS := kmr_top kmr_slice
BUILDS := $(basename $(notdir $(wildcard rtl/kmr_*.f)))
BUILDS := $(foreach b,$(BIG_BUILDS),$(filter $(b),$(BUILDS))) $(filter-out $(BIG_BUILDS),$(BUILDS))
WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
MODELS := $(basename $(notdir $(wildcard model/*.m)))
PROOFS := $(wildcard formal/*/*.sby)
EQUIVALENCE := $(wildcard formal/mutants/m*.ys)
FORMAL_DIR := build/formal
UNITS :=
CHECK_JOBS := 4
CI_CHECK_JOBS := 64
JOBS := $(shell nproc)

# -Wconversion is left off because it flags every sign conversion of an integer or unsized constant,
# and -Wunused because it flags each ram model that a build leaves out. verilator -Wall reports unused
# signals, with waivers per signal.
SLANG_FLAGS := --std 1364-2005 -Wextra -Wpedantic -Werror

YOSYS_ELAB = read_slang -f rtl/$(1).f --top $(1); hierarchy -check -top $(1); proc; flatten; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; check -assert

# $(call check,name,log,command) prints PASS or FAIL to $(TALLY), with the first errors below a FAIL
check = $(call verdict,$(1),$(2),$(3),$(TALLY))
verdict = if { $(3); } >$(2) 2>&1; then result=PASS; else result=FAIL; fi; \
	echo "$$result $(1)" | tee -a $(4); \
	[ $$result = PASS ] || grep -m 3 -iE '^%|error:|warning:|violat|deadlock|invariant' $(2) | sed 's/^/    /'

# $(call background,name,log,command) runs a check beside the others, and $(call collect,logs)
# waits for them and prints their results in the order given
background = while (($$(jobs -rp | wc -l) >= $(CHECK_JOBS))); do wait -n; done; rm -f $(2).verdict; \
	($(call verdict,$(1),$(2),$(3),$(2).verdict)) >$(2).out &
collect = wait; for log in $(1); do cat $$log.out; cat $$log.verdict >>$(TALLY) 2>/dev/null \
	|| echo "FAIL $$log (no result)" | tee -a $(TALLY); done
nothing = echo "FAIL $(1)" | tee -a $(TALLY)
summary = awk '{ n[$$1]++ } END { printf "%d passed, %d failed\n", n["PASS"], n["FAIL"]; \
	exit (n["FAIL"] > 0 || NR == 0) }' $(1)

.PHONY: all lint elab test coverage model formal mutants ci clean
all: ci

lint: TALLY = build/lint.tally
lint:
	@mkdir -p build/lint && : >$(TALLY)
	@$(if $(BUILDS),,$(call nothing,no rtl/kmr_*.f build to lint))
	@$(foreach b,$(BUILDS),\
	$(call background,verilator $(b),build/lint/$(b).verilator.log,\
	$(call job,$(b)) verilator --lint-only -Wall $(WAIVERS) -f rtl/$(b).f --top-module $(b))\
	$(call background,slang $(b),build/lint/$(b).slang.log,dv/bin/job slang $(SLANG_FLAGS) -f rtl/$(b).f --top $(b)))\
	$(call collect,$(foreach b,$(BUILDS),build/lint/$(b).verilator.log build/lint/$(b).slang.log))
	@$(call summary,$(TALLY))

elab: TALLY = build/elab.tally
elab:
	@mkdir -p build/elab && : >$(TALLY)
	@$(if $(BUILDS),,$(call nothing,no rtl/kmr_*.f build to elaborate))
	@$(foreach b,$(BUILDS),\
	$(call background,yosys $(b),build/elab/$(b).log,$(call elab_job,$(b)) yosys -p '$(call YOSYS_ELAB,$(b))'))\
	$(call collect,$(foreach b,$(BUILDS),build/elab/$(b).log))
	@$(call summary,$(TALLY))

test:
	@dv/bin/run $(UNITS)

coverage:
	@dv/bin/coverage $(UNITS)

mutants:
	@dv/bin/mutant run $(UNITS)

model: TALLY = build/model.tally
model:
	@mkdir -p build/model && : >$(TALLY)
	@$(if $(MODELS),,$(call nothing,no model/*.m to check))
	@$(foreach m,$(MODELS),\
	$(call check,rumur $(m),build/model/$(m).log,\
	rumur --threads 4 --output build/model/$(m).c model/$(m).m && cc -O2 -mcx16 -o build/model/$(m) build/model/$(m).c -lpthread \
	&& timeout 300 build/model/$(m) && grep -q 'No error found' build/model/$(m).log \
	&& ! grep -qiE 'deadlock|violat|failed|error trace' build/model/$(m).log);)
	@$(call summary,$(TALLY))

# $(call equivalence,mutant,script) runs a Yosys equivalence script in a folder that holds the
# sources as gold and a copy with the mutant applied as gate
equivalence = (dir=$(FORMAL_DIR)/$(1); rm -rf $$dir && mkdir -p $$dir/gate && ln -s $(CURDIR) $$dir/gold \
	&& cp -r rtl $$dir/gate && dv/bin/mutant apply $(1) $$dir/gate \
	&& cd $$dir && $(CURDIR)/dv/bin/job timeout 1800 yosys -q -l run.log -s $(CURDIR)/$(2))

# each proof runs every task of its .sby file, and sby exits non-zero on a failed or undecided task
formal: TALLY = $(FORMAL_DIR).tally
formal:
	@mkdir -p $(FORMAL_DIR) && : >$(TALLY)
	@$(if $(PROOFS)$(EQUIVALENCE),,$(call nothing,no formal proof to run))
	@$(foreach p,$(PROOFS),\
	$(call check,sby $(p),$(FORMAL_DIR)/$(basename $(notdir $(p))).log,\
	dv/bin/job timeout 1800 sby -f --prefix $(FORMAL_DIR)/$(basename $(notdir $(p))) $(p));)
	@$(foreach p,$(EQUIVALENCE),\
	$(call check,yosys $(p),$(FORMAL_DIR)/$(basename $(notdir $(p))).log,\
	$(call equivalence,$(basename $(notdir $(p))),$(p)));)
	@$(call summary,$(TALLY))

# every target runs even when an earlier one fails, and one that stops without a result counts as
# failed. The five targets run at once on one fifo of processor tokens. Each mutant row waits for the
# test build of its own unit, whose objects it then takes from the compiler cache, and the unmutated
# results are read once make test has ended. The outputs follow in order at the end.
ci:
	@rm -f build/*.tally build/test.ended build/{unit,sys}/*/build.done; mkdir -p build; \
	target() { local start=$$SECONDS result=0; \
	  $(MAKE) --no-print-directory $$1 CHECK_JOBS=$(CI_CHECK_JOBS) >build/$$1.log 2>&1 || result=1; \
	  echo "$$1 took $$((SECONDS - start)) s"; [ $$result = 0 ] && return 0; \
	  grep -qs '^FAIL' build/$$1.tally || echo "FAIL $$1 (stopped without a result)" >>build/$$1.tally; return 1; }; \
	export RUN_POOL=$$(mktemp -u); mkfifo $$RUN_POOL; exec 5<>$$RUN_POOL; printf '%$(JOBS)s' | tr ' ' + >&5; \
	{ target test; status=$$?; touch build/test.ended; exit $$status; } & test=$$!; \
	target lint & lint=$$!; target elab & elab=$$!; target formal & formal=$$!; \
	status=0; MUTANT_BESIDE=build/test.ended target mutants || status=1; \
	for pid in $$test $$lint $$elab $$formal; do wait $$pid || status=1; done; rm -f $$RUN_POOL; \
	cat build/{lint,elab,test,formal,mutants}.log; \
	cat build/{lint,elab,test,formal,mutants}.tally | $(call summary,) && exit $$status

clean:
	rm -rf build

include syn/syn.mk
