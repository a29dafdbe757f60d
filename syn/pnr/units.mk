# Floorplan figures of the units that hold RAM macros, by DESIGN_NAME

# bcf_ing_seg is bound by its 4,019 ports rather than its cells. At the default 40% utilization the die
# edge holds 3,312 pin positions, and at 22% it holds about 4,400.
ifeq ($(DESIGN_NAME),bcf_ing_seg)
export CORE_UTILIZATION = 22
endif
