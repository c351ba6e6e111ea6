export DESIGN_NAME = msa_front_top

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.60
