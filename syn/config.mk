# ============================================================================
# config.mk : OpenROAD flow set-up on IHP SG13G2
# ============================================================================
NVU_SYN   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
NVU_ROOT  ?= $(abspath $(NVU_SYN)/..)
NVU_TOP   ?= nvu_top
NVU_FLIST ?= rtl/nvu_top_ihp.f
NVU_DIE   ?= $(or $(NVU_DIE_$(NVU_TOP)),3000)
NVU_SRAM  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Layouts of one instance under a name of its own, as module and then parameter pairs
NVU_INSTANCE_nvu_fp_sts_search = nvu_fp_search WIN_PEAK 0
NVU_INSTANCE_nvu_fp_own         = nvu_fp
NVU_INSTANCE_nvu_cfo_own        = nvu_cfo
NVU_INSTANCE_nvu_sfd_own        = nvu_sfd
NVU_INSTANCE_nvu_top_own        = nvu_top
NVU_MODULE = $(or $(firstword $(NVU_INSTANCE_$(NVU_TOP))),$(NVU_TOP))

# Own logic of a parent, with the sub-modules that have layouts of their own cut out.
# The frontend reads them as black boxes, and own_logic.tcl turns their pins into ports.
NVU_CUT_nvu_fp_own  = nvu_fp_chain nvu_fp_search nvu_fp_trust nvu_fp_refine nvu_fp_refer
NVU_CUT_nvu_cfo_own = nvu_cfo_loop nvu_cfo_drift nvu_cfo_res nvu_cfo_time nvu_cfo_fit \
                      nvu_cfo_term
NVU_CUT_nvu_sfd_own = nvu_sfd_win nvu_sfd_proj nvu_sfd_det nvu_sfd_soft nvu_sfd_lead \
                      nvu_sfd_ctrl nvu_sfd_rec
NVU_CUT_nvu_top_own = nvu_host nvu_seq nvu_tx nvu_sts nvu_rfe nvu_cir nvu_sfd nvu_cfo nvu_fp \
                      nvu_acq nvu_dem
export SYNTH_BLACKBOXES       = $(strip $(NVU_CUT_$(NVU_TOP)))
export SYNTH_CANONICALIZE_TCL = $(if $(SYNTH_BLACKBOXES),$(NVU_SYN)/own_logic.tcl)
export PRE_IO_PLACEMENT_TCL   = $(if $(SYNTH_BLACKBOXES),$(NVU_SYN)/feedthrough.tcl)
# The pin placer's default assignment fails on the port groups of feedthrough.tcl, its
# annealing mode places them.
export PLACE_PINS_ARGS        = $(if $(SYNTH_BLACKBOXES),-annealing)
# The clock pins of the cut instances are outputs on the clock net. A port buffer there makes
# clock tree synthesis skip the net (CTS-0105), which left the 283 flops of nvu_fp_own on the
# bare clock net, so only the inputs of these layouts are buffered.
export BUFFER_PORTS_ARGS      = $(if $(SYNTH_BLACKBOXES),-inputs)

export DESIGN_NAME          = $(NVU_MODULE)
export DESIGN_NICKNAME      = nvu
export PLATFORM             = ihp-sg13g2

# ----------------------------------------------------------------------------
# Sources and constraints
# ----------------------------------------------------------------------------
NVU_LIST   := sh $(NVU_ROOT)/syn/flist.sh $(NVU_ROOT) $(NVU_FLIST)

export VERILOG_FILES        := $(shell $(NVU_LIST) files)
export VERILOG_INCLUDE_DIRS := $(shell $(NVU_LIST) incdirs)
export VERILOG_DEFINES      := $(shell $(NVU_LIST) defines)
export SDC_FILE             = $(NVU_ROOT)/syn/constraints.sdc

# Reduced sizes for layout, as name and value pairs for the frontend's -G.
# They apply only with NVU_REDUCED=1, so full-size unit runs stay as they are.
NVU_REDUCED ?= 0
NVU_PARAMS_nvu_acq          = LONG_CODE_LEN 31
NVU_PARAMS_nvu_cir          = LONG_CODE_LEN 31 MAX_SPREAD 2
NVU_PARAMS_nvu_sts          = STS_TAPS 4
NVU_PARAMS_nvu_dem          = FINGERS 1
NVU_PARAMS ?= $(strip $(wordlist 2,99,$(NVU_INSTANCE_$(NVU_TOP))) \
                $(if $(filter 1,$(NVU_REDUCED)),$(NVU_PARAMS_$(NVU_TOP))))
export VERILOG_TOP_PARAMS   = $(NVU_PARAMS)

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
# The largest array left to synthesis is the first-path refinement table (2,048 x 20 bits), a
# constant ROM that becomes logic. Every array that holds state sits behind a RAM wrapper or is
# at most 1,088 bits, so the limit is set to the table.
export SYNTH_MEMORY_MAX_BITS = 40960
export CORNERS              = slow fast

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------
# Every macro that the RAM wrappers can select, so a new memory needs no change here
NVU_MACROS = RM_IHPSG13_1P_256x16_c2_bm_bist \
             RM_IHPSG13_1P_256x32_c2_bm_bist \
             RM_IHPSG13_1P_512x16_c2_bm_bist \
             RM_IHPSG13_1P_512x32_c2_bm_bist \
             RM_IHPSG13_1P_1024x16_c2_bm_bist \
             RM_IHPSG13_1P_1024x32_c2_bm_bist \
             RM_IHPSG13_2P_256x16_c2_bm_bist \
             RM_IHPSG13_2P_256x32_c2_bm_bist \
             RM_IHPSG13_2P_512x16_c2_bm_bist \
             RM_IHPSG13_2P_512x32_c2_bm_bist \
             RM_IHPSG13_2P_1024x16_c2_bm_bist \
             RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(NVU_MACROS),$(NVU_SRAM)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(NVU_MACROS),$(NVU_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(NVU_MACROS),$(NVU_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(NVU_MACROS),$(NVU_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS      = $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_GDS       = $(foreach m,$(NVU_MACROS),$(NVU_SRAM)/gds/$(m).gds)

# ----------------------------------------------------------------------------
# Floorplan, power and timing repair
# ----------------------------------------------------------------------------
# Die edge per unit in um, for about 40 % cell utilization outside the macro halos
NVU_DIE_nvu_seq             = 500
NVU_DIE_nvu_tx              = 500
NVU_DIE_nvu_host            = 1000
NVU_DIE_nvu_rfe             = 2100
NVU_DIE_nvu_acq             = 1200
NVU_DIE_nvu_sts             = 1500
NVU_DIE_nvu_cir             = 3200
NVU_DIE_nvu_dem             = 2600
NVU_DIE_nvu_fp_refine       = 1100
NVU_DIE_nvu_fp_search       = 850
NVU_DIE_nvu_fp_sts_search   = 700
NVU_DIE_nvu_fp_chain        = 800
NVU_DIE_nvu_fp_refer        = 850
NVU_DIE_nvu_fp_trust        = 650
NVU_DIE_nvu_cfo_fit         = 950
NVU_DIE_nvu_cfo_res         = 1050
NVU_DIE_nvu_cfo_loop        = 950
NVU_DIE_nvu_cfo_term        = 750
NVU_DIE_nvu_cfo_drift       = 550
NVU_DIE_nvu_cfo_time        = 500
NVU_DIE_nvu_sfd_det         = 900
NVU_DIE_nvu_sfd_soft        = 700
NVU_DIE_nvu_sfd_ctrl        = 550
NVU_DIE_nvu_sfd_win         = 450
NVU_DIE_nvu_sfd_rec         = 450
NVU_DIE_nvu_sfd_lead        = 450
NVU_DIE_nvu_sfd_proj        = 2200
# The own-logic layouts are sized for their ports instead, at about 80 % of the pin slots on
# Metal2 and Metal3, which leaves their cells at 1 to 4 % of the core.
NVU_DIE_nvu_fp_own          = 2600
NVU_DIE_nvu_cfo_own         = 700
NVU_DIE_nvu_sfd_own         = 1100
NVU_DIE_nvu_top_own         = 2900

# The core sits 20 um inside the die to leave room for the power ring.
export DIE_AREA             := 0 0 $(NVU_DIE) $(NVU_DIE)
export CORE_AREA            := 20 20 $(shell expr $(NVU_DIE) - 20) $(shell expr $(NVU_DIE) - 20)
export PDN_TCL              = $(NVU_ROOT)/syn/pdn.tcl
# Macros with pins on a long edge need wide channels between them: the six delay-line macros of
# nvu_rfe (pins on one edge), the ten of nvu_dem and the eighteen two-port macros of nvu_cir (pins
# on both long edges). With 40 um halos the macro placer stacks them 80 um apart, too narrow for
# the pin nets, so these units take 80 um halos.
NVU_HALO_nvu_rfe            = 80 80
NVU_HALO_nvu_dem            = 80 80
NVU_HALO_nvu_cir            = 80 80
export MACRO_PLACE_HALO     = $(or $(NVU_HALO_$(NVU_TOP)),40 40)
# Units whose detailed routing does not converge at 0.60, or whose macros and halos cover about
# half of the core, place at a lower density on a larger die. The global routing of nvu_cir on a
# 2,900 um die ends without overflow only after 16 rip-up iterations, and its incremental reroute
# after the repair that follows stops in the maze router (GRT-0183), so nvu_cir has 3,200 um.
NVU_DENSITY_nvu_rfe         = 0.45
NVU_DENSITY_nvu_sts         = 0.50
NVU_DENSITY_nvu_cir         = 0.45
NVU_DENSITY_nvu_dem         = 0.45
NVU_DENSITY_nvu_sfd_proj    = 0.45
export PLACE_DENSITY        = $(or $(NVU_DENSITY_$(NVU_TOP)),0.60)
# One site of padding each side of every cell at detailed placement leaves room for the Metal2
# pin-access vias of neighbouring cells, and global routing reserves Metal2 tracks for them.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export FASTROUTE_TCL        = $(NVU_ROOT)/syn/fastroute.tcl
export TNS_END_PERCENT      = 100
# nvu_rfe, on a 2,100 um die, ended 0.05 ns short of hold at the fast corner with the routed
# parasitics after repair to 0.2 ns on the estimated ones, so it repairs to a wider margin.
NVU_HOLD_MARGIN_nvu_rfe     = 0.4
export HOLD_SLACK_MARGIN    = $(or $(NVU_HOLD_MARGIN_$(NVU_TOP)),0.2)
# ABC leaves buffer chains on wide nets, about half the cells of nvu_rfe.
# They are removed at floorplan, and placement repair buffers what needs it.
export REMOVE_ABC_BUFFERS   = 1
export PRE_CTS_TCL          = $(NVU_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(NVU_ROOT)/syn/repair.tcl
export POST_FINAL_REPORT_TCL = $(NVU_ROOT)/syn/signoff.tcl
