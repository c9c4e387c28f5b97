# OpenROAD-flow-scripts settings for the layout of one partition (make pnr).
#
# Used as DESIGN_CONFIG of the stock flow. LSN_PART names the partition
# wrapper (partitions page), LSN_CFG the configuration (dm for the release
# gate); the settings of syn/config.mk (sources, synthesis, libraries, macros,
# corners) hold, with the partition as the top module. Work folder:
# LSN_PNR_WORK (make pnr: build/pnr/<part>-<cfg>). Timing: syn/lsn_part.sdc.

LSN_PART ?= lsn_part_macgrp
LSN_TOP  := $(LSN_PART)
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NICKNAME = $(LSN_PART)_$(LSN_CFG)
export WORK_HOME       = $(if $(LSN_PNR_WORK),$(LSN_PNR_WORK),$(LSN_ROOT)/build/pnr/$(LSN_PART)-$(LSN_CFG))
export SDC_FILE        = $(LSN_ROOT)/syn/lsn_part.sdc

# The partition is laid out flat.
export SYNTH_HIERARCHICAL = 0

# ---------------------------------------------------------------- floorplan
# CORE_UTILIZATION (standard cells and macros together) and PLACE_DENSITY
# from syn/config.mk.
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
# MACRO_PLACE_HALO (2 2) from syn/config.mk. The macro
# placer keeps the halo free of standard cells; the PDN connects the macros'
# M4 pins to the M5 straps (platform grid).

# ---------------------------------------------------------------- timing repair
# Repair every violating endpoint, not the worst 5% only.
export TNS_END_PERCENT ?= 100
# Hold is repaired after the clock tree and after global routing, not after
# detailed routing, whose parasitics lower hold slack by a few picoseconds
# (the MAC group's hand-off outputs lost about 7 ps at BC between the two).
# Repair therefore aims 20 ps above zero (library time unit, ps); the
# floorplan step uses min(margin, 0) and is unaffected. The margin costs
# hold buffers only on paths within 20 ps of a violation, against a setup
# slack of about +200 ps after the clock tree.
export HOLD_SLACK_MARGIN ?= 20
