# Netlist tests and equivalence proofs, outside CI.
#
# make netlist-test   TMR flops and upsets in the configuration block netlist,
#                     the 16 x 16 chip netlist from X through reset, and chip
#                     scenarios on that netlist
# make equiv          each block's netlist proved equal to its RTL
#
# A block is a synthesis run: NAME_TOP, NAME_PARAMS, NAME_SDC and NAME_LISTS.

NETLIST_DIR := $(BUILD_DIR)/netlist
NETLIST_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh syn/constraints/*.sdc)
NETLIST_SEED ?= 1
NETLIST_SCENARIOS ?= single_hit one_cluster reset_traffic window_4

nd_config_TOP := nd_config
nd_config_PARAMS :=
nd_config_SDC :=
nd_config_LISTS := rtl/pkg.f rtl/common.f rtl/periphery.f

nd_top_16x16_TOP := nd_top
nd_top_16x16_PARAMS := ROWS=16 COLS=16
nd_top_16x16_SDC := syn/constraints/nd_top.sdc
nd_top_16x16_LISTS := rtl/nd_top.f

nd_periphery_TOP := nd_periphery
nd_periphery_PARAMS :=
nd_periphery_SDC :=
nd_periphery_LISTS := rtl/nd_top.f

nd_core_TOP := nd_core
nd_core_PARAMS :=
nd_core_SDC :=
nd_core_LISTS := rtl/nd_top.f

nd_column_TOP := nd_column
nd_column_PARAMS :=
nd_column_SDC :=
nd_column_LISTS := rtl/nd_top.f

nd_payload_buffer_TOP := nd_payload_buffer
nd_payload_buffer_PARAMS :=
nd_payload_buffer_SDC :=
nd_payload_buffer_LISTS := rtl/pkg.f rtl/common.f rtl/periphery_output.f

EQUIV_BLOCKS ?= nd_config nd_payload_buffer nd_core nd_periphery nd_top_16x16 nd_column

SCENARIO_TARGETS := $(addprefix netlist-scenario/,$(NETLIST_SCENARIOS))
NETLIST_CHECKS := netlist-tmr netlist-reset $(SCENARIO_TARGETS)
EQUIV_TARGETS := $(addprefix equiv/,$(EQUIV_BLOCKS))
CHIP_NETLIST := $(NETLIST_DIR)/nd_top_16x16/nd_top_netlist.v

.PHONY: netlist-test equiv $(NETLIST_CHECKS) $(EQUIV_TARGETS)

# Every check runs, and the summary names the failures
netlist-test:
	@failed=""; \
	for check in $(NETLIST_CHECKS); do \
	  $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; \
	done; \
	if [[ -n $$failed ]]; then echo "netlist-test: FAILED:$$failed"; exit 1; fi; \
	echo "netlist-test: $(words $(NETLIST_CHECKS)) checks passed"

equiv:
	@failed=""; \
	for check in $(EQUIV_TARGETS); do \
	  $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; \
	done; \
	if [[ -n $$failed ]]; then echo "equiv: FAILED:$$failed"; exit 1; fi; \
	echo "equiv: $(words $(EQUIV_TARGETS)) blocks equivalent"

# Synthesis of one block
$(NETLIST_DIR)/%/net.v: $(NETLIST_SOURCES)
	@$(NETLIST_SYNTH) $(NETLIST_DIR)/$* $($*_TOP) "$($*_PARAMS)" "$($*_SDC)" $($*_LISTS)

# The chip netlist stands in for nd_top under another name, behind
# dv/netlist/nd_top.sv, which takes the RTL top's parameters
$(CHIP_NETLIST): $(NETLIST_DIR)/nd_top_16x16/net.v
	@sed 's/^module nd_top(/module nd_top_netlist(/' $< > $@
	@grep -q '^module nd_top_netlist(' $@ || { echo "no module nd_top in $<"; rm -f $@; exit 1; }

# Triplicated registers: three flops a bit, then every flop upset in turn
netlist-tmr: $(NETLIST_DIR)/nd_config/net.v
	@python3 dv/netlist/tmr_flops.py $< nd_config $(nd_config_LISTS)
	@mkdir -p $(NETLIST_DIR)/tmr
	@python3 dv/netlist/tmr_upsets.py $< nd_config tb_tmr_netlist.u_dut \
	  $(NETLIST_DIR)/tmr/tmr_upsets.svh
	@$(NETLIST_SIM) $(NETLIST_DIR)/tmr/run tb_tmr_netlist $(NETLIST_SEED) \
	  dv/netlist/tb_tmr_netlist.f $< +incdir+$(NETLIST_DIR)/tmr

# Chip netlist from X through reset
netlist-reset: $(CHIP_NETLIST)
	@$(NETLIST_SIM) $(NETLIST_DIR)/reset_known tb_reset_known $(NETLIST_SEED) \
	  dv/netlist/tb_reset_known.f $<

# Chip scenarios on the netlist, judged by the reference model as in the chip tests
$(SCENARIO_TARGETS): netlist-scenario/%: $(CHIP_NETLIST)
	@[[ -n "$(TOP_TEST_C)" && -f dv/tests/cases/$*.cfg ]] \
	  || { echo "netlist-scenario/$*: no scenario or no testbench C sources"; exit 1; }
	@$(NETLIST_SIM) $(NETLIST_DIR)/top_$* tb_top $(NETLIST_SEED) dv/netlist/tb_top_netlist.f $< \
	  $(TOP_TEST_C) +scenario=dv/tests/cases/$*.cfg

# Equivalence of one block
$(EQUIV_TARGETS): equiv/%: $(NETLIST_DIR)/%/net.v
	@$(EQUIV_CHECK) $(NETLIST_DIR)/equiv/$* $($*_TOP) $(NETLIST_DIR)/$* "$($*_PARAMS)" $($*_LISTS)
