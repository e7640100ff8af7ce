# Module tests: one scenario of dv/tests/cases each, run on tb_module with a
# primary and three secondaries
MODULE_TEST_C = dv/module/tb_module_stim.c dv/module/tb_module_dpi.c \
  $(sort $(wildcard dv/module/nd_stim_chip?.c)) $(sort $(wildcard dv/model/*.c))

# $(call module_test,NAME,SEEDS,TIMEOUT)
define module_test
TESTS += module_$(1)
module_$(1)_TOP := tb_module
module_$(1)_FILES := dv/module/tb_module.f
module_$(1)_C = $$(MODULE_TEST_C)
module_$(1)_SEEDS := $(2)
module_$(1)_ARGS := +scenario=dv/tests/cases/module_$(1).cfg
module_$(1)_TWOSTATE_DUT := nd_top
module_$(1)_TIMEOUT := $(3)
endef

$(eval $(call module_test,each_input,1,600))
$(eval $(call module_test,four_lanes,1,600))
$(eval $(call module_test,four_lanes_latency_100,1,600))
$(eval $(call module_test,paced_one_lane,1,600))
$(eval $(call module_test,two_lanes,1,600))
$(eval $(call module_test,unpaced_one_lane,1,600))
$(eval $(call module_test,secondary_reset,1,600))
$(eval $(call module_test,primary_reset,1,600))
$(eval $(call module_test,readback,1,600))
$(eval $(call module_test,lane_move,1,600))
$(eval $(call module_test,enable_midstream,1,600))
$(eval $(call module_test,mode_changes,1,600))
$(eval $(call module_test,merge_off,1,600))
$(eval $(call module_test,move_held_lane,1,600))
