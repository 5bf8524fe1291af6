SCP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NICKNAME ?= scp_vpu

# sub-module runs
# a run is named after its module and takes the parameters of the module's instance; a module that two
# units instantiate with different parameters gets a second run name
scp_perm_fetch_PARAMS = INFO_W 180 DEPTH 4
scp_mask_fetch_DESIGN = scp_perm_fetch
scp_mask_fetch_PARAMS = INFO_W 49 DEPTH 4
scp_seq_entry_PARAMS = ENTRIES 8
scp_lsu_check_PARAMS = IDX_W 4
scp_lsu_drain_PARAMS = IDX_W 4
scp_lsu_st_PARAMS = IDX_W 4

# A module of fewer than about 35,000 cells with everything below it is laid out flat as one run. A
# run takes a sub-module as a macro only where the sub-module is larger than that or one run serves
# several identical instances.
scp_perm_exec_MACROS = scp_perm_gather
scp_alu_pipe_MACROS = scp_alu_exec
# the whole element engine has about 52,000 cells, so its fetches, address walk and bus side are
# laid out first
scp_lsu_elem_MACROS = scp_lsu_fetch_elem scp_lsu_elem_addr scp_lsu_elem_bus
# the table had about 67,000 cells as one module, so its entries are held in four banks that share
# one run
scp_lsu_table_bank_PARAMS = ENTRIES 4
scp_lsu_table_MACROS = scp_lsu_table_bank

export DESIGN_NAME = $(or $($(DESIGN_NICKNAME)_DESIGN),$(DESIGN_NICKNAME))
export VERILOG_TOP_PARAMS = $($(DESIGN_NICKNAME)_PARAMS)

# a run that takes macros reads no source of their modules, so slang imports each of their
# instances as the Liberty cell of the run and drops the parameters that the instance sets. With the
# source read, slang puts every parameter and localparam of the module on the black box, and the
# hierarchy check of the flow fails because the Liberty cell has none.
MACRO_DESIGNS = $(foreach run,$(MACRO_RUNS),$(or $($(run)_DESIGN),$(run)))
export VERILOG_FILES = $(filter-out $(addprefix $(SCP_ROOT)/rtl/,$(addsuffix .sv,$(MACRO_DESIGNS))),\
  $(addprefix $(SCP_ROOT)/,$(shell cat $(SCP_ROOT)/rtl/scp_vpu.f)))
export SDC_FILE = $(SCP_ROOT)/syn/constraint.sdc

# The detailed router frees the memory of each batch of route workers, and glibc malloc keeps it from
# the system: scp_vrf_bank held 5.2 GB at 30% of the first iteration, against 1.5 GB with jemalloc.
# jemalloc is therefore preloaded into the flow's tools where it is installed.
JEMALLOC ?= /usr/lib/x86_64-linux-gnu/libjemalloc.so.2
ifneq ($(wildcard $(JEMALLOC)),)
export LD_PRELOAD := $(JEMALLOC)
endif

# synthesis
export SYNTH_HDL_FRONTEND = slang
# yosys's SAT-based share pass ran for more than 20 minutes on this design without finishing, and
# the datapaths share their adders by hand, so the pass is skipped
export SYNTH_ARGS = -noabc -noshare
# flat mapping of the whole block ran past 50 minutes in ABC, so each unit is mapped on its own
export SYNTH_HIERARCHICAL = 1
export SYNTH_OPT_HIER = 1
export ADDER_MAP_FILE =

# unit tops
# a unit top takes the abstracts of its sub-module runs as macros, and synthesis keeps every module
# with a Liberty view as a black box
scp_rq_MACROS = scp_rq_queue scp_rq_mul scp_rq_sum scp_rq_clip
scp_perm_MACROS = scp_perm_plan scp_perm_fetch scp_perm_reduce scp_perm_exec scp_perm_wbuf
scp_mac_MACROS = scp_mac_queue scp_mac_mul scp_mac_sum
scp_mask_MACROS = scp_mask_fetch
scp_vrf_MACROS = scp_vrf_bank scp_vrf_return
scp_seq_MACROS = scp_seq_window scp_seq_entry scp_seq_disp_alu scp_seq_disp_mac scp_seq_disp_rq \
  scp_seq_disp_perm scp_seq_disp_mask scp_seq_disp_lsu scp_seq_board
scp_alu_MACROS = scp_alu_slot scp_alu_pipe scp_alu_div
scp_lsu_MACROS = scp_lsu_table scp_lsu_check scp_lsu_rob scp_lsu_drain scp_lsu_st scp_lsu_elem \
  scp_lsu_fetch_entry

# a unit synthesized whole (FLOW_VARIANT=whole) takes no macros
MACRO_RUNS = $(if $(filter whole,$(FLOW_VARIANT)),,$($(DESIGN_NICKNAME)_MACROS))
BLOCK_VIEWS = $(foreach run,$(MACRO_RUNS),\
  $(WORK_HOME)/results/$(PLATFORM)/$(run)/base/$(or $($(run)_DESIGN),$(run)))

# register-file macros
RAM_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
           $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(addsuffix .lef,$(BLOCK_VIEWS))
export ADDITIONAL_LIBS = $(RAM_LIBS) $(addsuffix _WC.lib,$(BLOCK_VIEWS))
export ADDITIONAL_GDS = $(foreach run,$(MACRO_RUNS),\
  $(WORK_HOME)/results/$(PLATFORM)/$(run)/base/6_final.gds)
export MACRO_PLACE_HALO = $(or $($(DESIGN_NICKNAME)_HALO),2 2)

# power grid of a run that takes macro runs
ifneq ($(strip $(MACRO_RUNS)),)
export PDN_TCL = $(SCP_ROOT)/syn/pdn_macros.tcl
endif

# the fake macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# corners, with the macro views added to both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(RAM_LIBS) $(addsuffix _BC.lib,$(BLOCK_VIEWS))

# hold repair
# the repair after global routing aims at a run's own margin, because detailed routing moves a few
# paths by a few ps. The repair after clock-tree synthesis keeps none, since a margin there adds a
# buffer to nearly every macro data pin and runs into the repair's buffer limit.
export HOLD_SLACK_MARGIN = $(if $(filter do-5_1_grt,$(MAKECMDGOALS)),$(or $($(DESIGN_NICKNAME)_ROUTE_HOLD_MARGIN),0),0)

# floorplan
# a run may set its own utilization, placement density, macro halo and top routing layer
export CORE_UTILIZATION = $(or $($(DESIGN_NICKNAME)_UTILIZATION),40)
export PLACE_DENSITY = $(or $($(DESIGN_NICKNAME)_DENSITY),0.60)
# and its own core aspect ratio, pin sides and macro arrangement
export CORE_ASPECT_RATIO = $(or $($(DESIGN_NICKNAME)_ASPECT_RATIO),1)
export PRE_IO_PLACEMENT_TCL = $($(DESIGN_NICKNAME)_PINS_TCL)
export MACRO_PLACEMENT_TCL = $($(DESIGN_NICKNAME)_MACRO_TCL)
# The abstract of a run blocks every layer that the run uses, and the run that takes it reaches its
# M6 power pins from M7 stripes, so every run taken as a macro routes no higher than its own stripes.
TAKEN_RUNS = $(sort $(foreach var,$(filter %_MACROS,$(.VARIABLES)),$($(var))))
export MAX_ROUTING_LAYER = $(or $($(DESIGN_NICKNAME)_MAX_ROUTING_LAYER),\
  $(if $(filter $(DESIGN_NICKNAME),$(TAKEN_RUNS)),M6,M7))

# the queues hold their lane stores and have about as many cells as scp_shadow, so they take its
# floorplan, and keep a hold margin after global routing because a rerun costs more than an hour
# The detailed router of this flow holds about 0.75 MB per um2 of core whatever the utilization
# (11 GB for scp_perm_fetch at 25%), and at 25% this queue would need about 13 GB. It takes the
# shared utilization with a lower placement density instead.
scp_rq_queue_UTILIZATION = 40
scp_rq_queue_DENSITY = 0.50
scp_rq_queue_ROUTE_HOLD_MARGIN = 5
scp_mac_queue_UTILIZATION = 25
scp_mac_queue_DENSITY = 0.45
scp_mac_queue_ROUTE_HOLD_MARGIN = 5

# the 208 pins of a register-file macro sit on its left edge at the M4 pitch, and a 2 um halo left
# global routing congested at the shared utilization, so the bank gets a wide channel on each side
scp_vrf_bank_UTILIZATION = 20
scp_vrf_bank_DENSITY = 0.45
scp_vrf_bank_HALO = 6 4
# The routed bank missed hold at the fast corner on a path from the write data flops to a macro data
# pin, which needs 50 ps of hold, by 0.3 ps with no margin and by 0.5 ps with 5 ps, because detailed
# routing shortens that wire against the global route.
scp_vrf_bank_ROUTE_HOLD_MARGIN = 15

# 3,100 ports need a longer edge than 40% gives the cells of this mux
scp_vrf_return_UTILIZATION = 15
scp_vrf_return_DENSITY = 0.30
# The banks and read returns have pins on all four edges, about six per um on a return, and every
# return takes all 2,048 read-data bits of the banks. With 10 um around each macro at 40%, global
# placement found 40% of the routing tiles over capacity, so the top keeps 25 um around each macro,
# has the larger die of 30% and routes up to M9. A macro run blocks M1 to M6 over its whole area and
# M7 runs one way only, so M8 and M9 are the layers that cross it. The top keeps a hold margin after
# global routing like the bank, whose write data reach the register files with no logic between.
scp_vrf_UTILIZATION = 30
scp_vrf_HALO = 25 25
scp_vrf_MAX_ROUTING_LAYER = M9
scp_vrf_ROUTE_HOLD_MARGIN = 5


# 1,791 ports need a die perimeter of at least 172 um, where 40% gives this board 110 um
scp_seq_board_UTILIZATION = 12
# 4,182 ports need a die perimeter of at least 402 um, where 40% gives the entry store 296 um
scp_seq_entry_UTILIZATION = 20
# 5,251 ports need a die perimeter of at least 504 um, where 40% gives the ALU slot 352 um
scp_alu_slot_UTILIZATION = 18

# the shared utilization left 12,722 violations after the first detailed-routing iteration
scp_shadow_UTILIZATION = 25
scp_shadow_DENSITY = 0.45
# most detailed-routing violations of this run were M2 end-of-line keep-outs between two pins of one
# AO221x1, so synthesis keeps off AO221. The platform sets its dont-use list after this file is read,
# so the run overrides the whole list.
ifeq ($(DESIGN_NICKNAME),scp_shadow)
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* AO221*
endif

# the operand fetch of the mask unit keeps a hold margin after global routing because a rerun costs
# more than an hour, and takes 40% like scp_rq_queue to bound the memory of detailed routing
scp_mask_fetch_UTILIZATION = 40
scp_mask_fetch_DENSITY = 0.50
scp_mask_fetch_ROUTE_HOLD_MARGIN = 5
# the operand fetch of the permute unit is the same module with wider info, laid out at 25%
scp_perm_fetch_UTILIZATION = 25
scp_perm_fetch_DENSITY = 0.45
scp_perm_fetch_ROUTE_HOLD_MARGIN = 5
# The cells of the mask top gather at the pins of the fetch macro, so they get a density of 0.45. The
# fetch has pins on all four edges, about five per um. The macro placer put it in a corner 11 um from
# the die edge, and global routing up to M7 ended with 20,233 overflows, so the fetch sits in the
# middle of the core with a ring of 10 um free of rows, and the top routes up to M9 to cross it.
scp_mask_DENSITY = 0.45
scp_mask_MACRO_TCL = $(SCP_ROOT)/syn/macro_center.tcl
scp_mask_MAX_ROUTING_LAYER = M9
ifeq ($(DESIGN_NICKNAME),scp_mask)
export MACRO_ROWS_HALO_X = 10
export MACRO_ROWS_HALO_Y = 10
endif
scp_mask_ROUTE_HOLD_MARGIN = 5

# The requant top takes 25 macro runs: the queue and eight each of the multiply, sum and clip stages.
# A macro run blocks M1 to M6 over its area and M7 runs one way only, so the top routes up to M9 like
# the mask top, and keeps the same hold margin after global routing.
scp_rq_MAX_ROUTING_LAYER = M9
scp_rq_ROUTE_HOLD_MARGIN = 5
# The macro placer spread the lanes across the die, and the head data of the queue missed setup on its
# way to the multiply macros, so syn/macro_rq.tcl places every lane beside the queue pins that feed
# it. The cluster is 345 um square with its channels, and 25% gives a core of 383 um around it.
scp_rq_MACRO_TCL = $(SCP_ROOT)/syn/macro_rq.tcl
scp_rq_UTILIZATION = 25

# slack per corner and the routed-net count, read by scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(SCP_ROOT)/syn/corner_report.tcl
