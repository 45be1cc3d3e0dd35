SHELL := /bin/bash
export TMPDIR := /tmp

# compiler cache through verilator's own hook, so that mutant builds skip the runtime library
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

BUILDS := $(basename $(notdir $(wildcard rtl/kmr_*.f)))
WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
MODELS := $(basename $(notdir $(wildcard model/*.m)))
PROOFS := $(wildcard formal/*/*.sby)
UNITS :=

# -Wconversion is left off because it flags every sign conversion of an integer or unsized constant,
# and -Wunused because it flags each ram model that a build leaves out. verilator -Wall reports unused
# signals, with waivers per signal.
SLANG_FLAGS := --std 1364-2005 -Wextra -Wpedantic -Werror

YOSYS_ELAB = read_slang -f rtl/$(1).f --top $(1); hierarchy -check -top $(1); proc; flatten; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; check -assert

# $(call check,name,log,command) prints PASS or FAIL to $(TALLY), with the first errors below a FAIL
check = if { $(3); } >$(2) 2>&1; then result=PASS; else result=FAIL; fi; \
	echo "$$result $(1)" | tee -a $(TALLY); \
	[ $$result = PASS ] || grep -m 3 -iE '^%|error:|warning:|violat|deadlock|invariant' $(2) | sed 's/^/    /'
nothing = echo "FAIL $(1)" | tee -a $(TALLY)
summary = awk '{ n[$$1]++ } END { printf "%d passed, %d failed\n", n["PASS"], n["FAIL"]; \
	exit (n["FAIL"] > 0 || NR == 0) }' $(1)

.PHONY: all lint elab test model formal mutants ci clean
all: ci

lint: TALLY = build/lint.tally
lint:
	@mkdir -p build/lint && : >$(TALLY)
	@$(if $(BUILDS),,$(call nothing,no rtl/kmr_*.f build to lint))
	@$(foreach b,$(BUILDS),\
	$(call check,verilator $(b),build/lint/$(b).verilator.log,\
	verilator --lint-only -Wall $(WAIVERS) -f rtl/$(b).f --top-module $(b));\
	$(call check,slang $(b),build/lint/$(b).slang.log,slang $(SLANG_FLAGS) -f rtl/$(b).f --top $(b));)
	@$(call summary,$(TALLY))

elab: TALLY = build/elab.tally
elab:
	@mkdir -p build/elab && : >$(TALLY)
	@$(if $(BUILDS),,$(call nothing,no rtl/kmr_*.f build to elaborate))
	@$(foreach b,$(BUILDS),\
	$(call check,yosys $(b),build/elab/$(b).log,yosys -p '$(call YOSYS_ELAB,$(b))');)
	@$(call summary,$(TALLY))

test:
	@dv/bin/run $(UNITS)

mutants:
	@dv/bin/mutant run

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

# each proof runs every task of its .sby file, and sby exits non-zero on a failed or undecided task
formal: TALLY = build/formal.tally
formal:
	@mkdir -p build/formal && : >$(TALLY)
	@$(if $(PROOFS),,$(call nothing,no formal/*/*.sby proof to run))
	@$(foreach p,$(PROOFS),\
	$(call check,sby $(p),build/formal/$(basename $(notdir $(p))).log,\
	timeout 1800 sby -f --prefix build/formal/$(basename $(notdir $(p))) $(p));)
	@$(call summary,$(TALLY))

# every target runs even when an earlier one fails, and one that stops without a result counts as failed
ci:
	@rm -f build/*.tally; status=0; for target in lint elab test mutants; do \
	  $(MAKE) --no-print-directory $$target || { status=1; \
	    grep -qs '^FAIL' build/$$target.tally || echo "FAIL $$target (stopped without a result)" >>build/$$target.tally; }; \
	done; \
	cat build/{lint,elab,test,mutants}.tally | $(call summary,) && exit $$status

clean:
	rm -rf build

include syn/syn.mk
