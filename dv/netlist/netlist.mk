# Netlist tests and equivalence proofs, outside CI.
#
# make netlist-test   TMR flops and upsets in the configuration block netlist,
#                     TMR flops in the periphery netlist of make synth, the
#                     16 x 16 chip netlist from X through reset, chip
#                     scenarios on that netlist, and the routed 16 x 16 chip
#                     from X through reset and in one scenario (rules beside
#                     the layout targets)
# make equiv          each block's netlist proved equal to its RTL: the
#                     blocks of make synth at full size, our own runs of the
#                     configuration block and the periphery, the whole
#                     16 x 16 chip flat and by units, and the routed netlist
#                     of every layout of make pnr (rules beside the layout
#                     targets)
#
# A block of our own is a synthesis run: NAME_TOP, NAME_PARAMS, NAME_SDC and
# NAME_LISTS.

NETLIST_DIR := $(BUILD_DIR)/netlist
NETLIST_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh syn/constraints/*.sdc)
NETLIST_SEED ?= 1
NETLIST_SCENARIOS ?= single_hit one_cluster reset_traffic window_4

nd_config_TOP := nd_config
nd_config_PARAMS :=
nd_config_SDC :=
nd_config_LISTS := rtl/pkg.f rtl/common.f rtl/periphery.f

nd_periphery_own_TOP := nd_periphery
nd_periphery_own_PARAMS :=
nd_periphery_own_SDC :=
nd_periphery_own_LISTS := syn/lists/nd_periphery.f
nd_periphery_own_JOB_LINES := control_rule: off

nd_top_16x16_TOP := nd_top
nd_top_16x16_PARAMS := ROWS=16 COLS=16
nd_top_16x16_SDC := syn/constraints/nd_top.sdc
nd_top_16x16_LISTS := rtl/nd_top.f
# With the control rule on, the proof stops without an answer at the reset
# synchronizer, whose second flop drives every clear of the chip and has no
# partner of its own in the reference. The make synth top, which holds the
# same synchronizer, is proved with the rule on.
nd_top_16x16_JOB_LINES := control_rule: off
nd_top_16x16_BUDGET_S := 2400
# The proof follows the synthesis stages in about 6.4 GB. With 4 GB the
# checker dropped the stages and had no answer, so the budget is 10 GB, and
# no other large job should run beside it.
nd_top_16x16_BUDGET_GB := 10

# The 16 x 16 chip by units, built the way make synth builds the full-size
# chip. Each unit is synthesized at its 16 x 16 parameters with the units
# below it left as boxes, and its proof takes the same boxes, which eqcheck
# compares at their pins, so the wiring between units is proved by the unit
# above. Every box is proved at the parameters its parent gives it.
SPLIT_16X16_UNITS := core column matrix periphery chip

split_16x16_core_TOP := nd_core
split_16x16_core_PARAMS :=
split_16x16_core_SDC := syn/constraints/nd_core.sdc
split_16x16_core_LISTS := syn/lists/nd_core.f
split_16x16_core_KEEP :=

# The column's reference reads the core RTL for its box
split_16x16_column_TOP := nd_column
split_16x16_column_PARAMS := CORE_ROWS=2
split_16x16_column_SDC := syn/constraints/nd_column.sdc
split_16x16_column_LISTS := syn/lists/nd_column.f rtl/matrix_core.f
split_16x16_column_KEEP :=
split_16x16_column_BOXES := nd_core
split_16x16_column_JOB_LINES := control_rule: off

split_16x16_matrix_TOP := nd_matrix
split_16x16_matrix_PARAMS := ROWS=16 COLS=16
split_16x16_matrix_SDC := syn/constraints/nd_matrix.sdc
split_16x16_matrix_LISTS := syn/lists/nd_matrix.f
split_16x16_matrix_KEEP :=
split_16x16_matrix_BOXES := nd_column

split_16x16_periphery_TOP := nd_periphery
split_16x16_periphery_PARAMS := NUM_COLUMNS=2 NUM_CORE_ROWS=2
split_16x16_periphery_SDC := syn/constraints/nd_periphery.sdc
split_16x16_periphery_LISTS := syn/lists/nd_periphery.f
split_16x16_periphery_JOB_LINES := control_rule: off

split_16x16_chip_TOP := nd_top
split_16x16_chip_PARAMS := ROWS=16 COLS=16
split_16x16_chip_SDC := syn/constraints/nd_top.sdc
split_16x16_chip_LISTS := syn/lists/nd_top.f
split_16x16_chip_KEEP :=
split_16x16_chip_BOXES := nd_matrix nd_periphery

SPLIT_16X16_BLOCKS := $(addprefix split_16x16_,$(SPLIT_16X16_UNITS))

# Blocks of the full-size hierarchical synthesis (make synth), each proved
# with the blocks below it as boxes, compared at their pins. The column's
# synthesis reads the core as a timing model, so its reference reads the core
# RTL as a box.
SHIPPED_EQUIV_BLOCKS := nd_core nd_column nd_matrix nd_periphery nd_top
equiv_boxes_nd_column := nd_core
equiv_lists_nd_column := rtl/matrix_core.f
equiv_boxes_nd_matrix := nd_column
equiv_boxes_nd_top := nd_matrix nd_periphery
# The stages of the reset release pipeline drive asynchronous clears, and with
# the control rule on the proofs of the column and the periphery stop without
# an answer at a stage that has no partner of its own in the reference, as
# the 16 x 16 chip does at the synchronizer.
equiv_job_lines_nd_column := control_rule: off
equiv_job_lines_nd_periphery := control_rule: off

OWN_EQUIV_BLOCKS := nd_config nd_periphery_own nd_top_16x16 $(SPLIT_16X16_BLOCKS)
EQUIV_BLOCKS ?= $(OWN_EQUIV_BLOCKS) $(SHIPPED_EQUIV_BLOCKS)

SCENARIO_TARGETS := $(addprefix netlist-scenario/,$(NETLIST_SCENARIOS))
NETLIST_CHECKS := netlist-tmr netlist-tmr-periphery netlist-reset $(SCENARIO_TARGETS)
EQUIV_TARGETS := $(addprefix equiv/,$(EQUIV_BLOCKS))
OWN_EQUIV_TARGETS := $(addprefix equiv/,$(OWN_EQUIV_BLOCKS))
SHIPPED_EQUIV_TARGETS := $(addprefix equiv/,$(SHIPPED_EQUIV_BLOCKS))
CHIP_NETLIST := $(NETLIST_DIR)/nd_top_16x16/nd_top_netlist.v

.PHONY: netlist-test equiv netlist-tmr-periphery $(NETLIST_CHECKS) $(OWN_EQUIV_TARGETS) $(SHIPPED_EQUIV_TARGETS)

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
	for check in $(EQUIV_TARGETS) $(ROUTED_EQUIV_TARGETS); do \
	  $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; \
	done; \
	if [[ -n $$failed ]]; then echo "equiv: FAILED:$$failed"; exit 1; fi; \
	echo "equiv: $(words $(EQUIV_TARGETS) $(ROUTED_EQUIV_TARGETS)) netlists equivalent"

# Synthesis of one block. NAME_KEEP, where given (empty or not), replaces the
# modules kept whole, NAME_BOXES are left as black boxes and NAME_MODELS
# are their timing models, which the block's netlist then also waits for.
.SECONDEXPANSION:
$(NETLIST_DIR)/%/net.v: $(NETLIST_SOURCES) $$($$*_MODELS)
	@$(if $(filter-out undefined,$(origin $*_KEEP)),NETLIST_SYNTH_KEEP="$($*_KEEP)") \
	  NETLIST_SYNTH_BOXES="$($*_BOXES)" NETLIST_SYNTH_MODELS="$(abspath $($*_MODELS))" \
	  $(NETLIST_SYNTH) $(NETLIST_DIR)/$* $($*_TOP) "$($*_PARAMS)" "$($*_SDC)" $($*_LISTS)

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

# Three flops a bit in the periphery netlist of make synth as well
netlist-tmr-periphery: $(SYNTH_DIR)/nd_periphery/synth.done
	@python3 dv/netlist/tmr_flops.py $(call synth_netlist,nd_periphery) nd_periphery \
	  $(call SYNTH_LIST,nd_periphery)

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

# Equivalence of one block of our own synthesis runs, with its boxes
$(OWN_EQUIV_TARGETS): equiv/%: $(NETLIST_DIR)/%/net.v
	@EQUIV_JOB_LINES="$($*_JOB_LINES)" EQUIV_BUDGET_S=$(or $($*_BUDGET_S),1200) \
	  $(if $($*_BUDGET_GB),EQUIV_BUDGET_GB=$($*_BUDGET_GB)) \
	  $(EQUIV_CHECK) $(NETLIST_DIR)/equiv/$* $($*_TOP) $< "$($*_PARAMS)" "$($*_BOXES)" $($*_LISTS)

# Every unit of the 16 x 16 chip
.PHONY: equiv/split_16x16
equiv/split_16x16:
	@failed=""; \
	for check in $(addprefix equiv/,$(SPLIT_16X16_BLOCKS)); do \
	  $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; \
	done; \
	if [[ -n $$failed ]]; then echo "equiv/split_16x16: FAILED:$$failed"; exit 1; fi; \
	echo "equiv/split_16x16: $(words $(SPLIT_16X16_BLOCKS)) units equivalent"

# Equivalence of one block of the hierarchical synthesis
$(SHIPPED_EQUIV_TARGETS): equiv/%: $(SYNTH_DIR)/%/synth.done
	@EQUIV_JOB_LINES="$(equiv_job_lines_$*)" \
	  $(EQUIV_CHECK) $(NETLIST_DIR)/equiv/$* $* $(call synth_netlist,$*) "" "$(equiv_boxes_$*)" \
	  $(call SYNTH_LIST,$*) $(equiv_lists_$*)
