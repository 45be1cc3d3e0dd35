SYN_UNITS := $(basename $(notdir $(wildcard rtl/kmr_*.f)))
PNR_UNITS := kmr_ras kmr_mem
UNIT ?=

# $(call orfs,unit,work folder,timing stage,targets) runs the stock flow on one unit. Each unit's
# folder is cleared first, because the flow does not track its settings.
orfs = TMPDIR=/tmp KMR_STAGE=$(3) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=syn/config.mk UNIT=$(1) WORK_HOME=$(CURDIR)/$(2) $(4)

# $(call figures,report,fields) prints the named fields of the summary line, or fails if one is not a number
figures = awk -v fields="$(2)" 'END { n = split(fields, name, " "); for (i = 1; i <= n; i++) { \
	  value = ""; for (j = 1; j < NF; j++) if ($$j == name[i]) value = $$(j + 1); \
	  if (value !~ /^-?[0-9.]+$$/) { print "no " name[i] " figure"; exit 1 } \
	  printf "%s %s  ", name[i], value } }' $(1)

# $(call elapsed,start) prints the minutes and seconds since start
elapsed = seconds=$$(( $$(date +%s) - $(1) )); printf '%dm%02ds' $$((seconds / 60)) $$((seconds % 60))

.PHONY: synth pnr
synth:
	@status=0; for unit in $(or $(UNIT),$(SYN_UNITS)); do \
	  dir=build/syn/$$unit; rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	  if $(call orfs,$$unit,$$dir,synth,synth run RUN_SCRIPT=syn/timing.tcl) >$$dir/flow.log 2>&1 \
	    && line=$$($(call figures,$$dir/timing.rpt,setup.WC setup.BC hold.WC hold.BC cells macros)); then \
	    verdict=PASS; grep -qE 'setup\.(WC|BC) -' $$dir/timing.rpt && verdict=FAIL; \
	  else \
	    verdict=FAIL; line="flow failed, see $$dir/flow.log"; \
	  fi; \
	  [ $$verdict = PASS ] || status=1; \
	  echo "$$verdict $$unit  $$line $$($(call elapsed,$$start))"; \
	  [ -s $$dir/timing.rpt ] || grep -m 3 -E '^Error|\[ERROR' $$dir/flow.log | sed 's/^/    /'; \
	done; \
	echo "hold after synthesis is with ideal clocks and no wires, so it is indicative only"; \
	exit $$status

pnr:
	@status=0; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  dir=build/pnr/$$unit; rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	  logs=$$dir/logs/asap7/$$unit/base; \
	  if $(call orfs,$$unit,$$dir,final,finish run RUN_SCRIPT=syn/timing.tcl) >$$dir/flow.log 2>&1 \
	    && drc=$$(grep -oE '"detailedroute__route__drc_errors": *[0-9]+' $$logs/5_2_route.json | grep -oE '[0-9]+$$') \
	    && line=$$($(call figures,$$dir/timing.rpt,unrouted setup.WC setup.BC hold.WC hold.BC cells macros)); then \
	    verdict=PASS; grep -qE '(setup|hold)\.(WC|BC) -|unrouted [1-9]' $$dir/timing.rpt && verdict=FAIL; \
	    [ $$drc = 0 ] || verdict=FAIL; routed=routed; grep -q 'unrouted 0 *$$' $$dir/timing.rpt || routed="not routed"; \
	    line="$$routed  drc $$drc  $$line"; \
	  else \
	    verdict=FAIL; line="flow stopped after $$(ls -t $$logs 2>/dev/null | grep -m 1 log), see $$dir/flow.log"; \
	  fi; \
	  [ $$verdict = PASS ] || status=1; \
	  echo "$$verdict $$unit  $$line $$($(call elapsed,$$start))"; \
	done; \
	exit $$status

# gate-level reset check from x, on the routed netlist of make pnr, or else on the synthesized netlist
# of make pnr or make synth
NETLIST_UNITS := kmr_ras kmr_mem
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

.PHONY: netlist
netlist:
	@status=0; for unit in $(or $(UNIT),$(NETLIST_UNITS)); do \
	  dir=build/netlist/$$unit; rm -rf $$dir; mkdir -p $$dir; \
	  netlist=; for file in build/pnr/$$unit/results/asap7/$$unit/base/{6_final,1_2_yosys}.v \
	    build/syn/$$unit/results/asap7/$$unit/base/1_2_yosys.v; do \
	    [ -n "$$netlist" ] || [ ! -s $$file ] || netlist=$$file; \
	  done; \
	  if [ ! -s dv/netlist/tb_$$unit.sv ]; then \
	    verdict=FAIL; line="no testbench dv/netlist/tb_$$unit.sv"; \
	  elif [ -z "$$netlist" ]; then \
	    verdict=FAIL; line="no netlist, run make pnr UNIT=$$unit or make synth UNIT=$$unit first"; \
	  elif iverilog -g2012 -I rtl/include -s tb_$$unit -o $$dir/sim dv/netlist/tb_$$unit.sv $$netlist \
	      $$(cat rtl/macros.f) $(CELL_MODELS) >$$dir/build.log 2>&1 \
	    && vvp -n $$dir/sim >$$dir/sim.log 2>&1 && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
	    verdict=PASS; line=$$netlist; \
	  else \
	    verdict=FAIL; line="$$netlist, see $$dir/sim.log"; \
	  fi; \
	  [ $$verdict = PASS ] || status=1; \
	  echo "$$verdict $$unit  $$line"; \
	  grep -m 5 '^FAIL' $$dir/sim.log 2>/dev/null | sed 's/^/    /'; \
	done; \
	exit $$status
