# ============================================================================
# config.mk : unit layout setup for the stock flow
# ============================================================================

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_SRC ?= $(abspath $(PNR_DIR)/../..)

# unit: rxcond, dfe, slicer, timing, regs, super, ckpt, diag, echo, next,
# ffe, ffe_filt, ffe_grad, ffe_lms, ffe_coef, ffe_adjoint or thp_pair (one
# pair's precoder of dk_thp)
UNIT    ?= slicer

# build: 0 full, 1 ap
UNIT_AP ?= 0

ifeq ($(filter 0 1,$(UNIT_AP)),)
$(error config.mk: UNIT_AP must be 0 or 1, not $(UNIT_AP))
endif

# ============================================================================
# Unit sizes
# ============================================================================

# Each unit is laid out as one pair where it is per pair. The first group
# fits the machine at full size. The cancellers, the precoder pair and the
# DFE are laid out with fewer taps and the same pipeline stages. Eight taps
# are the fewest the round robin allows, and three such NEXT cancellers come
# to about 88,000 cells, so dk_next keeps one, on a history as long as its
# own window. The precoder pair at 8 taps came to 56,000 cells, so it has
# 4, the fewest its level terms allow. The DFE came to 57,749 cells at its
# 48 taps and 33,635 at 24 (make syn-dfe UNIT_LAYOUT=1), so it has 22,
# which come to 31,140 cells. dk_ffe has 8 taps, the fewest its adder tree
# and the taps beside the cursor allow, and still synthesizes to 124,084
# cells, about 15,000 per tap. That size serves make syn-ffe UNIT_LAYOUT=1
# and the gate-level bench, and make pnr lays out its five parts instead,
# each at the same 8 taps: the filter (ffe_filt), the regressor, products
# and lane sum of the update (ffe_grad), the update tags and passes
# (ffe_lms), the taps with their presets, bus port and tap write (ffe_coef)
# and the adjoint (ffe_adjoint). ffe_lms has no lane parameter.
# The ap build has one lane where the full build has two, so the parts
# that take a lane count get 1 there. dk_ffe_lms has no lane parameter and
# no build parameter, and is the same logic in both builds.
lanes := $(if $(filter 1,$(UNIT_AP)),1,2)

size_rxcond   := ApBuild $(UNIT_AP)
size_slicer   := ApBuild $(UNIT_AP)
size_timing   := ApBuild $(UNIT_AP)
size_regs     := ApBuild $(UNIT_AP)
size_super    := ApBuild $(UNIT_AP)
size_ckpt     := ApBuild $(UNIT_AP)
size_diag     := ApBuild $(UNIT_AP)

size_echo     := ApBuild $(UNIT_AP) EchoTaps 8
size_next     := ApBuild $(UNIT_AP) NextTaps 8 EchoTaps 8 Cancellers 1
size_thp_pair := Lanes $(lanes) Taps 4
size_dfe      := ApBuild $(UNIT_AP) Taps 22
size_ffe      := ApBuild $(UNIT_AP) Taps 8

size_ffe_filt    := Lanes $(lanes) Taps 8
size_ffe_grad    := Lanes $(lanes) Taps 8
size_ffe_lms     := Taps 8
size_ffe_coef    := Lanes $(lanes) Taps 8
size_ffe_adjoint := Lanes $(lanes) Taps 8

ifeq ($(origin size_$(UNIT)),undefined)
$(error config.mk: no layout size for unit $(UNIT))
endif

# ============================================================================
# Design
# ============================================================================

export PLATFORM             = asap7
export DESIGN_NAME          = dk_$(UNIT)
export DESIGN_NICKNAME      = dk_$(UNIT)$(if $(filter 1,$(UNIT_AP)),_ap)

export VERILOG_FILES        = $(addprefix $(PNR_SRC)/,$(shell grep -E '^rtl/' $(PNR_SRC)/rtl/dk_dsp.f))
export VERILOG_INCLUDE_DIRS = $(PNR_SRC)/rtl/pkg
export VERILOG_TOP_PARAMS   = $(size_$(UNIT))
export SDC_FILE             = $(PNR_DIR)/constraint.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2500

# The checkpoint banks are fakeram7_2048x39 macros. Their Liberty is in ns,
# so it is read after the cell libraries, whose ps set the SDC unit.
ifeq ($(UNIT),ckpt)
export ADDITIONAL_LEFS      = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS      = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib
endif

include $(PNR_DIR)/../flow.mk

# The two banks are 166.6 um tall with every pin on one long side and the
# clock pin at one end. They face each other across a channel that holds
# the cells and the pins, with both clock pins and clk_i at its foot
# (ckpt_macros.tcl, ckpt_io.tcl), so the registers sit within about 20 by
# 40 um of the clock pin. The core is twice as tall as wide to fit a bank.
#
# Every input has a 20 ps minimum delay against the ideal clock, so hold
# buffers must make up each register's clock latency. On a 219 um square
# core at 15 % utilization clk_i sat 143 um from the register tree and the
# latency came to 342 ps at WC, more than the 1,322 hold buffers the repair
# may insert could make up.
#
# The clock tree is one tree for the registers and the banks, and is not
# padded at the bank clock pins to the register latency. The read data
# leaves a bank 218 ps after its clock, so the early bank clock costs no
# hold slack. Sink clusters of up to 30 flops within 40 um bring the skew
# at WC from 55 to 13 ps.
#
# A 20 ps hold margin keeps the hold slack positive after detailed routing.
ifeq ($(UNIT),ckpt)
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 2
export HOLD_SLACK_MARGIN    = 20
export MACRO_PLACEMENT_TCL  = $(PNR_DIR)/ckpt_macros.tcl
export IO_CONSTRAINTS       = $(PNR_DIR)/ckpt_io.tcl
export CTS_ARGS             = -sink_clustering_enable -repair_clock_nets \
                              -no_insertion_delay -sink_clustering_size 30 \
                              -sink_clustering_max_diameter 40
endif

# Most of the 1,377 registers of the diagnostic take a port or a register
# set straight from an input, so 633 of them must be delayed by the whole
# clock latency (about 160 ps at WC through three buffer levels). That needs
# about 2,520 hold buffers, a little over the 20 % of the cell count that
# the repair after CTS may insert, and the flow stops there. The repair is
# moved to a hook that allows twice as many.
ifeq ($(UNIT),diag)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PNR_DIR)/cts_repair.tcl
export CTS_BUFFER_PERCENT     = 40
endif

# The supervisor reads the DFE taps of every pair, so its 4,105 ports need a
# die perimeter of about 394 um, four times that of a square core at the
# usual utilization for its cells.
ifeq ($(UNIT),super)
export CORE_UTILIZATION     = 10
endif

# ============================================================================
# Reports
# ============================================================================

# Adds the per-corner slack, cell and routing figures to the final report.
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final.tcl
