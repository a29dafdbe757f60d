# Floorplan figures of the units, by DESIGN_NAME
#
# The macros stand in columns placed by macro_grid.tcl, and the standard cells fill the channels
# between them. Each die is the macro columns plus channels wide enough for the unit's cells at
# about 40% of the channel area, and a 2 um margin. A channel under 18 um is refused, because rows
# narrower than about 14 um beside a macro get no tap cells and the rows lose 2 um to each halo.
# Where a unit has many ports the die is made larger instead, because the pin placer keeps two
# tracks between pins and needs about 0.096 um of perimeter for each port bit.
#
# bcf_ctl's first die passed macro placement and failed pin placement on its port count. On the
# enlarged die the pin placer alone, run on the placed cells of the first, found 32,436 slots for the
# 28,972 pins. None of the other floorplans, nor the enlarged bcf_spray die, has been run.
MACRO_UNITS := bcf_ing_buf bcf_ing_sched bcf_voq_ctl bcf_ctl bcf_spray bcf_egr_reord bcf_egr_reasm

ifneq ($(filter $(DESIGN_NAME),$(MACRO_UNITS)),)
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro_grid.tcl
export BCF_MACRO_STACK_GAP = 2.16
export BCF_MACRO_PAIR_GAP = 0.5
export BCF_MACRO_MIN_CHANNEL = 18
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/clock_pin.tcl
# A die and core are given, so the utilization default of config.mk must stay unset
export CORE_UTILIZATION =
endif

# 32 fakeram7_256x256 (buffer banks) and 56 fakeregfile_128x64 in 15 columns, 4 and 9 high
ifeq ($(DESIGN_NAME),bcf_ing_buf)
export DIE_AREA = 0 0 512 354
export CORE_AREA = 2 2 510 352
export PLACE_DENSITY = 0.50
endif

# 64 fakeregfile_128x64 in 8 columns, 8 high
ifeq ($(DESIGN_NAME),bcf_ing_sched)
export DIE_AREA = 0 0 343 304
export CORE_AREA = 2 2 341 302
export PLACE_DENSITY = 0.50
endif

# 48 fakeregfile_32x46 in 3 columns, 18 high
ifeq ($(DESIGN_NAME),bcf_voq_ctl)
export DIE_AREA = 0 0 342 354
export CORE_AREA = 2 2 340 352
export PLACE_DENSITY = 0.50
endif

# 192 fakeregfile_128x64 (the lanes of the transmit rings) in 10 columns, 21 high. The die is set
# by the 28,972 port bits, which need a perimeter of 2,781 um.
ifeq ($(DESIGN_NAME),bcf_ctl)
export DIE_AREA = 0 0 780 780
export CORE_AREA = 2 2 778 778
export PLACE_DENSITY = 0.50
endif

# 396 fakeregfile_128x64 (the data queues of the 12 links) in 10 columns, 41 high. The die is set
# by the 56,034 port bits, which need a perimeter of 5,379 um.
ifeq ($(DESIGN_NAME),bcf_spray)
export DIE_AREA = 0 0 1476 1476
export CORE_AREA = 2 2 1474 1474
export PLACE_DENSITY = 0.50
endif

# 256 fakeram7_256x256 (the four cell store banks, each 8 deep and 8 wide) and 256
# fakeregfile_128x64 in 31 columns, 12 and 29 high
ifeq ($(DESIGN_NAME),bcf_egr_reord)
export DIE_AREA = 0 0 1125 1044
export CORE_AREA = 2 2 1123 1042
export PLACE_DENSITY = 0.50
endif

# 1,104 fakeregfile_128x64 in 45 columns, 25 high. The descriptor, link and spare arrays of the
# 32,768 descriptors hold 1,024 of them.
ifeq ($(DESIGN_NAME),bcf_egr_reasm)
export DIE_AREA = 0 0 824 904
export CORE_AREA = 2 2 822 902
export PLACE_DENSITY = 0.50
endif

# bcf_ing_seg is bound by its 4,019 ports rather than its cells. At the default 40% utilization the die
# edge holds 3,312 pin positions, and at 22% it holds about 4,400.
ifeq ($(DESIGN_NAME),bcf_ing_seg)
export CORE_UTILIZATION = 22
endif
