# OpenROAD flow configuration for Balasore-SURF on ASAP7. BS_ROOT is the repository,
# BS_TOP the module to lay out and BS_PARAMS its parameter overrides.
export PLATFORM        = asap7
export DESIGN_NAME     = $(BS_TOP)
export DESIGN_NICKNAME = $(BS_NICKNAME)

export VERILOG_FILES      = $(shell cd $(BS_ROOT) && syn/files.sh rtl/bs_files.f) \
                            $(BS_ROOT)/rtl/ram/asap7/bs_ram_1rw_macro.sv \
                            $(BS_ROOT)/rtl/ram/asap7/bs_ram_1r1w_macro.sv \
                            $(BS_ROOT)/rtl/ram/asap7/bs_ram_1r1w_pack_macro.sv \
                            $(BS_ROOT)/rtl/ram/asap7/bs_ram_1r1w_mask_macro.sv
export VERILOG_DEFINES    = -D BS_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(BS_PARAMS)
export SDC_FILE           = $(BS_ROOT)/syn/bs.sdc

# Glue run: the sub-unit modules listed in BS_GLUE are cut out by syn/glue.tcl. A pin of
# the unit that went straight to a sub-unit is now wired to a port of the run, and is
# left as a plain net instead of getting a buffer. A glue run has few cells and many
# pins, so its die comes from its line of syn/pnr_runs.txt (DIE_AREA and CORE_AREA on
# the command line), large enough for the pins, and replaces the core utilization.
ifneq ($(strip $(BS_GLUE)),)
export BS_GLUE
export SYNTH_CANONICALIZE_TCL = $(BS_ROOT)/syn/glue.tcl
export SYNTH_INSBUF           = 0
endif
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

FAKERAMS = fakeram7_256x32 fakeram_256x64 fakeram_256x128 fakeram7_2048x39 fakeram7_64x28 \
           fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The detailed router's memory grows with the fixed shapes of every region it has
# routed. The platform grid joins the M1 and M2 rails with a via cut every 36 nm, 2.3
# million cuts on bs_iig, and without them its route needed 3.4 GB instead of 5.8 GB at
# 10 %. Our copy of the grid spaces those cuts 1.08 um apart.
export PDN_TCL          = $(BS_ROOT)/syn/pdn.tcl

# Rows between macros can be narrower than the 5.4 um pitch of the M5 straps and miss the
# VDD strap (bs_msr_scale2, a channel at x = 257 um). syn/tapcell.tcl removes row segments
# under 6 um, which changes nothing on a unit without macros, and syn/pdn_check.tcl stops
# the floorplan if any placed cell still has no path to the grid.
export TAPCELL_TCL      = $(BS_ROOT)/syn/tapcell.tcl
export POST_PDN_TCL     = $(BS_ROOT)/syn/pdn_check.tcl

export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# bs_iig has 79 register file macros, each with its 210 signal pins on one edge, and an
# automatic placement at 25 % utilization ran out of memory in detailed routing. Its
# macros go in columns of six by syn/macro_columns.tcl, each pair of columns facing one
# channel of standard cells, in a die sized to fit them. Its I/O pins stay on the top
# and bottom edges, where the channels end.
ifeq ($(BS_TOP),bs_iig)
export DIE_AREA            = 0 0 239.76 241.38
export CORE_AREA           = 2.16 2.16 237.6 239.22
export MACRO_PLACEMENT_TCL = $(BS_ROOT)/syn/macro_columns.tcl
export MACRO_COLUMN_HEIGHT = 6
export MACRO_CHANNEL       = 13.824
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
else ifeq ($(BS_NICKNAME),bs_match_entry_ram)
# The entry RAM of bs_match (six macro rows of nine macros) had the same trouble. Its
# columns are taken in word slice order (g_col), so the six macros of one slice stand
# in one column and the read multiplexer and the write data of a bit stay in its channel.
export DIE_AREA            = 0 0 164.16 241.38
export CORE_AREA           = 2.16 2.16 162.0 239.22
export MACRO_PLACEMENT_TCL = $(BS_ROOT)/syn/macro_columns.tcl
export MACRO_COLUMN_HEIGHT = 6
export MACRO_COLUMN_KEY    = g_col
export MACRO_CHANNEL       = 13.824
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
export HOLD_BUFFER_PERCENT = 100
else ifneq ($(filter bs_msr_scale bs_nms_rows bs_ram_1r1w_macro,$(BS_TOP)),)
# The macro clock tree of a store scale reaches its 63 macros between 441 and 729 ps at
# WC, against 495 to 610 ps at the registers (bs_msr_scale2), so clock tree synthesis
# adds 3,000 to 4,000 hold buffers in front of the macro pins. At 35 % six of them found
# no legal site, and at 30 % global routing was left with 24 overflowing edges next to
# the macros' read data pins. Units with many macros get more room and a wider halo.
# The RAM runs of bs_match are macro arrays whose few cells are the read multiplexer at
# those pins, so they get the same room.
# Hold buffer limit of the RAM runs (syn/post_cts.tcl)
ifeq ($(BS_TOP),bs_ram_1r1w_macro)
export HOLD_BUFFER_PERCENT = 100
endif
# The matcher's head RAM ended at -1.1 ps of hold at BC from wr_data to a macro
ifeq ($(BS_NICKNAME),bs_match_head_ram)
export HOLD_PORT_MARGIN = 15
endif
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 4 4
# A port path of bs_nms_rows lost 20 ps of hold in detailed routing (syn/post_cts.tcl)
ifeq ($(BS_TOP),bs_nms_rows)
export HOLD_PORT_MARGIN = 15
endif
else ifeq ($(strip $(DIE_AREA)),)
export CORE_UTILIZATION = 35
endif
# A RAM run of bs_match is repaired only as far as its cut budget (syn/cut_budgets.tcl),
# and the entry RAM's global route ended at +3.8 ps on the select of its read
# multiplexer. The RAM runs are repaired to 20 ps of setup slack to leave room for the
# detailed route.
ifeq ($(BS_TOP),bs_ram_1r1w_macro)
export SETUP_SLACK_MARGIN = 20
endif

export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=
export TNS_END_PERCENT  = 100

# Clock tree. The macro tree's long leaf wires gave up to 400 ps of skew against the
# register tree on bs_iig, and buffering every 60 um took the worst hold miss at the macro
# pins from 130 to 73 ps before repair.
export CTS_BUF_DISTANCE = 60

# The ports are re-timed against our own tree before the repair at this step, so the
# flow's own repair is skipped and syn/post_cts.tcl runs it.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(BS_ROOT)/syn/post_cts.tcl

# Worst slack per corner, which the flow's own metrics give only over both corners
export POST_FINAL_REPORT_TCL = $(BS_ROOT)/syn/corner_slack.tcl

# Hold is repaired before detailed routing, which then changes the clock tree a little
# (the worst hold slack of the finished runs fell by up to 8.3 ps), so the repair aims at
# 15 ps over the 20 ps hold uncertainty. At 30 ps every flop that feeds another flop
# directly, which has 16 to 18 ps at BC, needed a hold buffer, and the delay lines of
# bs_det_filter ran into the resizer's buffer limit.
export HOLD_SLACK_MARGIN ?= 15

# Yosys lists constant tables as read-only memories next to the RAM arrays, and the
# largest table (bs_norm, 512 x 16) is 8,192 bits. The 4,096-bit rule for RAM arrays is
# checked by syn/synth_report.sh and syn/pnr_check.py, which skip arrays without a write port.
export SYNTH_MEMORY_MAX_BITS = 8192
