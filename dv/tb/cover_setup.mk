# Extra rules for the harness's Verilated build, read after Vbcf_top.mk in its object folder

# The coverage setup functions run once at start-up, and gcc takes far longer on them at -O1 than at
# -O0. Files with more than 1,000 cover points, or the groups of files that include them, are
# built at -O0 and without the slow-path PCH, which gcc refuses at another optimization level.
COVER_SETUP_FILES := $(shell grep -c __vlCoverInsert *__Slow.cpp | awk -F: '$$2 > 1000 { print $$1 }')
COVER_SETUP_GROUPS := $(if $(COVER_SETUP_FILES),$(shell grep -l -F $(addprefix -e ,$(COVER_SETUP_FILES)) *_vm_classes_Slow_*.cpp 2>/dev/null))
COVER_SETUP_OBJS := $(patsubst %.cpp,%.o,$(or $(COVER_SETUP_GROUPS),$(COVER_SETUP_FILES)))

ifneq ($(COVER_SETUP_OBJS),)
$(COVER_SETUP_OBJS): override private OPT_SLOW := -O0
$(COVER_SETUP_OBJS): private VK_PCH_I_SLOW :=
endif
