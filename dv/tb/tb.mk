# Top-level C++ harness obj/bcf_tb, with the Verilated bcf_top when rtl/top/bcf_top.sv exists
TB_CXX ?= g++
TB_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
TB_BUILD := build/tb
TB_SRCS := $(wildcard dv/tb/*.cpp)
TB_HDRS := $(wildcard dv/tb/*.h) $(MODEL_HDRS)
TB_OBJS := $(patsubst dv/tb/%.cpp,$(TB_BUILD)/obj/%.o,$(TB_SRCS))
TB_LDLIBS := -lz -pthread

# Set TB_RTL=0 to build the model-only harness while the RTL top does not elaborate
TB_RTL ?= $(if $(wildcard rtl/top/bcf_top.sv),1,0)

# The flavour file changes only when TB_RTL does, so that switching relinks the harness
TB_FLAVOUR := $(TB_BUILD)/flavour
$(shell mkdir -p $(TB_BUILD) && (echo $(TB_RTL) | cmp -s - $(TB_FLAVOUR) || echo $(TB_RTL) > $(TB_FLAVOUR)))

ifeq ($(TB_RTL),1)
TB_VERILATOR_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_VDIR := $(TB_BUILD)/vdut
TB_VLIBS := $(TB_VDIR)/libVbcf_top.a $(TB_VDIR)/libverilated.a
TB_RTL_LISTS := -f rtl/common.f -f rtl/ing.f -f rtl/fab.f -f rtl/egr.f -f rtl/top.f
TB_RTL_SRCS := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f)
TB_COVERAGE_FLAGS ?= $(COVERAGE_FLAGS)
# cover_setup.mk builds the group of files that holds the coverage setup at -O0, while the rest of the
# cold code stays at -O1 for a short start-up
TB_VFLAGS ?= --cc -j 0 --assert --x-assign unique --x-initial unique -O3 -Wno-fatal -Wno-lint -Wno-style \
	--output-split 20000 --output-split-cfuncs 2000 $(TB_COVERAGE_FLAGS)
TB_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
TB_BUILD_JOBS ?= $(shell nproc)
TB_RTL_CXXFLAGS := -DBCF_TB_RTL -I$(TB_VDIR) -isystem $(TB_VERILATOR_ROOT)/include \
	-isystem $(TB_VERILATOR_ROOT)/include/vltstd -Iinclude $(if $(TB_COVERAGE_FLAGS),-DBCF_TB_COVERAGE)

$(TB_VDIR)/Vbcf_top.h $(TB_VLIBS) &: $(TB_RTL_SRCS)
	@mkdir -p $(TB_VDIR)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(TB_VDIR) --prefix Vbcf_top --top-module bcf_top $(TB_RTL_LISTS)
	$(MAKE) -C $(TB_VDIR) -f Vbcf_top.mk -f $(CURDIR)/dv/tb/cover_setup.mk -j $(TB_BUILD_JOBS) $(TB_OPT)

$(TB_BUILD)/obj/tb_dut_rtl.o: $(TB_VDIR)/Vbcf_top.h
endif

.PHONY: tb-smoke
TESTS += tb-smoke

$(TB_BUILD)/obj/%.o: dv/tb/%.cpp $(TB_HDRS) $(TB_FLAVOUR)
	@mkdir -p $(@D)
	$(TB_CXX) $(TB_CXXFLAGS) $(if $(filter 1,$(TB_RTL)),$(TB_RTL_CXXFLAGS)) -Idv/model -Idv/tb -Iinclude -c $< -o $@

obj/bcf_tb: $(TB_OBJS) $(MODEL_LIB) $(TB_VLIBS) $(TB_FLAVOUR)
	@mkdir -p $(@D)
	$(TB_CXX) $(TB_CXXFLAGS) $(TB_OBJS) $(MODEL_LIB) $(TB_VLIBS) $(TB_LDLIBS) -o $@

# The same harness without the RTL top, for the runs on the model, so that they do not wait for the
# Verilated build
TB_MODEL_BIN := $(TB_BUILD)/bcf_tb_model
TB_MODEL_OBJS := $(patsubst dv/tb/%.cpp,$(TB_BUILD)/model-obj/%.o,$(TB_SRCS))

$(TB_BUILD)/model-obj/%.o: dv/tb/%.cpp $(TB_HDRS)
	@mkdir -p $(@D)
	$(TB_CXX) $(TB_CXXFLAGS) -Idv/model -Idv/tb -Iinclude -c $< -o $@

$(TB_MODEL_BIN): $(TB_MODEL_OBJS) $(MODEL_LIB)
	$(TB_CXX) $(TB_CXXFLAGS) $(TB_MODEL_OBJS) $(MODEL_LIB) $(TB_LDLIBS) -o $@

# One build of the RTL harness, which every run on the RTL top reuses
.PHONY: tb-build-rtl
tb-build-rtl: obj/bcf_tb

# A short uniform run of each DUT the harness was built with. Exit code 3 (a target missed, no mismatch)
# passes here, because the targets are judged on the runs of the requirements.
TB_SMOKE_RUN := --nodes=16 --traffic=uniform,load=0.5 --warmup=10000 --cycles=20000 --seed=1

tb-smoke: $(TB_MODEL_BIN)
	$(TB_MODEL_BIN) --dut=model $(TB_SMOKE_RUN) --log=$(TB_BUILD)/smoke-model.log; status=$$?; \
		[ $$status -eq 0 ] || [ $$status -eq 3 ]

# The same run on the RTL top
ifeq ($(TB_RTL),1)
.PHONY: tb-smoke-rtl
TESTS += tb-smoke-rtl

tb-smoke-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl $(TB_SMOKE_RUN) --log=$(TB_BUILD)/smoke-rtl.log; status=$$?; \
		[ $$status -eq 0 ] || [ $$status -eq 3 ]

# Directed cases on the RTL top that pass
TB_DIRECTED_RTL := tb-seq-wrap-rtl tb-cell-boundary-rtl tb-strict-idle-rtl tb-link-break-rtl tb-control-loss-rtl \
	tb-mesh-short-rtl tb-mcast-one-rtl tb-mcast-self-rtl
TESTS += $(TB_DIRECTED_RTL)
COVERAGE_RUNS += tb-smoke-rtl $(TB_DIRECTED_RTL)

# The group of all 64 nodes passes on the RTL top but takes about 20 minutes, so it stays outside CI
TB_DIRECTED_RTL_LONG := tb-mcast-all-rtl

# Multicast toward a node whose links all go down: the last copy of the run is neither delivered nor
# counted as dropped
TB_DIRECTED_RTL_ISSUES := tb-mcast-down-rtl
KNOWN_ISSUE_TESTS += $(TB_DIRECTED_RTL_ISSUES)
.PHONY: $(TB_DIRECTED_RTL) $(TB_DIRECTED_RTL_LONG) $(TB_DIRECTED_RTL_ISSUES)

$(TB_DIRECTED_RTL) $(TB_DIRECTED_RTL_LONG) $(TB_DIRECTED_RTL_ISSUES): tb-%-rtl: obj/bcf_tb
	$(MAKE) tb-$* TB_DUT=rtl
endif

TB_DUT ?= model
TB_BIN = $(if $(filter rtl,$(TB_DUT)),obj/bcf_tb,$(TB_MODEL_BIN))
TB_RUN = $(if $(filter rtl,$(TB_DUT)),BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@-rtl.dat) $(TB_BIN) --dut=$(TB_DUT)

# Directed top-level cases, short enough for make test. Each fault or traffic kind checks that its case
# happened, and the scoreboard ties every lost packet to a logged fault.
TB_DIRECTED := tb-link-break tb-control-loss tb-all-voqs tb-cell-boundary tb-seq-wrap tb-strict-idle
TB_SHORT := --nodes=16 --traffic=uniform,load=0.5 --warmup=5000 --cycles=40000 --seed=3
.PHONY: $(TB_DIRECTED)
TESTS += $(TB_DIRECTED)

# A link dropping mid-cell, and a missing word, an early rx_start and rx_pcs_ok low inside a cell
tb-link-break: $(TB_BIN)
	$(TB_RUN) $(TB_SHORT) --fault=gap:5@10000,early:6@15000,pcs:7@20000,cutcell:3@25000 \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log

# A control cell lost each way on two links, carrying grants and status messages
tb-control-loss: $(TB_BIN)
	$(TB_RUN) $(TB_SHORT) --fault=ctldrop:2@10000,ctldrop:8@20000 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-all-voqs: $(TB_BIN)
	$(TB_RUN) --traffic=allvoqs --delay=100-600 --warmup=0 --cycles=40000 --seed=3 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# Packets ending exactly at a cell boundary next to 9,216-byte packets of 39 cells, both ways
tb-cell-boundary: $(TB_BIN)
	$(TB_RUN) --nodes=16 --traffic=boundary --delay=100-600 --warmup=5000 --cycles=60000 --seed=3 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# The cell of sequence 4,095 from node 1 lost, so the window skips it across the wrap
tb-seq-wrap: $(TB_BIN)
	$(TB_RUN) --nodes=16 --traffic=single,into=1,port=3 --warmup=5000 --cycles=40000 --fault=seqdrop:1@4095 \
		--seed=3 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# A 9,216-byte class 0 packet, open with one grant, waits 190,000 cycles behind a strict class 7 and is
# not discarded as idle (IDLE_LIMIT 20,000)
tb-strict-idle: $(TB_BIN)
	$(TB_RUN) --nodes=16 --credit=1024 --traffic=strictidle --delay=100-100 --warmup=0 --cycles=160000 --seed=3 \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log

# Multicast groups of one node, of all 64 nodes and of nodes that include the DUT itself, and copies toward a
# node whose links all go down, which are dropped and counted. The DUT sends multicast only.
TB_MCAST := tb-mcast-one tb-mcast-all tb-mcast-self tb-mcast-down
TB_MCAST_RUN := --warmup=20000 --cycles=40000 --seed=3
.PHONY: $(TB_MCAST)
TESTS += $(TB_MCAST)

tb-mcast-one: $(TB_BIN)
	$(TB_RUN) --nodes=16 --traffic=mcast,group=one,load=0.3 $(TB_MCAST_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-mcast-all: $(TB_BIN)
	$(TB_RUN) --traffic=mcast,group=all,load=0.01 $(TB_MCAST_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-mcast-self: $(TB_BIN)
	$(TB_RUN) --nodes=16 --traffic=mcast,group=self,load=0.1 $(TB_MCAST_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-mcast-down: $(TB_BIN)
	$(TB_RUN) --nodes=16 --traffic=mcast,group=one,load=0.3 --fault=isolate:5@30000 $(TB_MCAST_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

# Mesh mode, the DUT wired link to link with two model adapters, a short run of the requirements' command line
.PHONY: tb-mesh-short
TESTS += tb-mesh-short

tb-mesh-short: $(TB_BIN)
	$(TB_RUN) --mode=mesh --peers=2 --tcs=4 --traffic=mix:64-9216 --seed=4 --warmup=5000 --cycles=30000 \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log

# The remote adapters refresh in step: their vectors meet on one plane and hold the DUT's data cells
# behind them long enough to overrun the receiver's window. A known issue of the control cell link choice.
.PHONY: tb-refresh-incast
KNOWN_ISSUE_TESTS += tb-refresh-incast

tb-refresh-incast: $(TB_BIN)
	$(TB_RUN) --traffic=single,node=1,port=0 --sync-refresh=1 --warmup=0 --cycles=20000 --seed=1 \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log

# Returns lost each way on two links. Their cells are repaired by the totals of later returns and of the
# repeats sent with the next vector, so the run ends with nothing outstanding and credit conserved per port.
.PHONY: tb-return-loss
TESTS += tb-return-loss

tb-return-loss: $(TB_BIN)
	$(TB_RUN) $(TB_SHORT) --fault=retdrop:2@10000,retdrop:8@20000 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# Node 1 sends the DUT a status vector every 400 cycles, ten times, alone, beside 300 packets into the DUT, beside
# 200 packets from the DUT to itself, and beside both. That is 0.16 messages per cycle on the receive lanes on
# average, so no received message may be dropped by age (CTL:0012) or for full lanes (CTL:0011). The last
# phase sends 300 packets from the DUT to node 1, whose grants take the grant lanes into bcf_voq_ctl.
TB_CTL_AGE_PHASES := vectors vectors,remote=300 vectors,self=200 vectors,remote=300,self=200 vectors,out=300
.PHONY: tb-ctl-age
TESTS += tb-ctl-age

tb-ctl-age: $(TB_BIN)
	@status=0; for phase in $(TB_CTL_AGE_PHASES); do \
		echo "tb-ctl-age: --traffic=$$phase"; \
		$(TB_RUN) --nodes=2 --traffic=$$phase --warmup=0 --cycles=6000 --seed=3 \
			--log=$(TB_BUILD)/$@-$(TB_DUT)-$${phase//[,=]/-}.log || status=1; \
	done; exit $$status

# Node 1 of a four-adapter system reset three times 300 cycles apart, so that it comes back three
# incarnations on with no cell of the ones in between out. Every peer must take one restart and the pairs
# resume. Four resets bring back the value the peers hold. There the restarted node still takes data cells
# that its peers sent to its earlier incarnation once it has taken their answers, so that run is a
# known-issue check.
TB_RESTARTS_RUN := --system=4 --traffic=uniform,load=0.5 --reset-at=20000 --warmup=5000 --cycles=60000 --drain=100000 \
	--seed=2
.PHONY: tb-system-restarts tb-system-restart-same
TESTS += tb-system-restarts
KNOWN_ISSUE_TESTS += tb-system-restart-same

tb-system-restarts: $(TB_BIN)
	$(TB_RUN) $(TB_RESTARTS_RUN) --resets=3 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-system-restart-same: $(TB_BIN)
	$(TB_RUN) $(TB_RESTARTS_RUN) --resets=4 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# The restart handshake under late announcing cells. Every control cell toward a DUT takes the fabric's
# longest delay while it carries announce and the shortest once it does not, so the last announcing cells
# of a handshake, with their grants and returns, arrive after the sender's first cell without announce.
# tb-late-announce does this at first contact with one peer and the DUT's cells to itself, and
# tb-system-late-announce to node 1's cells after its restart in the four-adapter system. Nothing may be
# written off, and every packet must arrive.
# In tb-system-restart-quiet node 1 exchanges packets only until traffic cycle 2,000, so it goes quiet during
# its first-contact announcing, and is reset four times from cycle 9,000. Every peer must take the restart
# once, nothing may be written off, and its packets must arrive once it is back.
TB_RESTART_HANDSHAKE := tb-late-announce tb-system-late-announce tb-system-restart-quiet
TB_LATE_ANNOUNCE_RUN := --nodes=2 --traffic=uniform,load=0.5 --fault=announce:all@0 --warmup=0 --cycles=20000 \
	--drain=100000 --seed=3
TB_SYSTEM_LATE_ANNOUNCE_RUN := --system=4 --traffic=uniform,load=0.5 --reset-at=9000 --fault=announce:1@9000 \
	--warmup=5000 --cycles=20000 --drain=100000 --seed=2
TB_RESTART_QUIET_RUN := --system=4 --traffic=uniform,load=0.5,quiet=1:2000-9000 --reset-at=9000 --resets=4 \
	--warmup=5000 --cycles=20000 --drain=100000 --seed=2
.PHONY: $(TB_RESTART_HANDSHAKE)
TESTS += $(TB_RESTART_HANDSHAKE)

tb-late-announce: $(TB_BIN)
	$(TB_RUN) $(TB_LATE_ANNOUNCE_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-system-late-announce: $(TB_BIN)
	$(TB_RUN) $(TB_SYSTEM_LATE_ANNOUNCE_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-system-restart-quiet: $(TB_BIN)
	$(TB_RUN) $(TB_RESTART_QUIET_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log

# The same runs on the RTL top. The four-adapter late-announce run takes several minutes there, so it
# stays outside CI.
ifeq ($(TB_RTL),1)
TB_RESTART_HANDSHAKE_RTL := tb-late-announce-rtl tb-system-restart-quiet-rtl
TB_RESTART_HANDSHAKE_RTL_ISSUES :=
TESTS += $(TB_RESTART_HANDSHAKE_RTL)
COVERAGE_RUNS += $(TB_RESTART_HANDSHAKE_RTL)
KNOWN_ISSUE_TESTS += $(TB_RESTART_HANDSHAKE_RTL_ISSUES)
.PHONY: $(TB_RESTART_HANDSHAKE_RTL) $(TB_RESTART_HANDSHAKE_RTL_ISSUES) tb-system-late-announce-rtl

$(TB_RESTART_HANDSHAKE_RTL) $(TB_RESTART_HANDSHAKE_RTL_ISSUES) tb-system-late-announce-rtl: tb-%-rtl: obj/bcf_tb
	$(MAKE) tb-$* TB_DUT=rtl
endif

# Status incasts beside uniform 128-byte traffic: every remote adapter turns its 128 VOQs toward the DUT on
# at once, or the DUT turns on all 8,192 of its VOQs at once. Messages may be dropped by age and throughput
# may fall, but nothing accepted is lost and every VOQ empties after the drain. They take minutes on the
# model, so they stay outside CI.
TB_INCAST := tb-incast-remote tb-incast-dut
TB_INCAST_RUN := --warmup=5000 --cycles=40000 --seed=5
.PHONY: $(TB_INCAST)

tb-incast-remote: $(TB_BIN)
	$(TB_RUN) --traffic=uniform,load=0.5,len=128-128,incast=remote,at=10000 $(TB_INCAST_RUN) \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log; status=$$?; [ $$status -eq 0 ] || [ $$status -eq 3 ]
	grep -q "incast, VOQs emptied .* met " $(TB_BUILD)/$@-$(TB_DUT).log

tb-incast-dut: $(TB_BIN)
	$(TB_RUN) --traffic=uniform,load=0.5,len=128-128,incast=dut,at=10000 $(TB_INCAST_RUN) \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log; status=$$?; [ $$status -eq 0 ] || [ $$status -eq 3 ]
	grep -q "incast, VOQs emptied .* met " $(TB_BUILD)/$@-$(TB_DUT).log

# 128-byte packets over every VOQ at 95% load, short enough for CI: no mismatch and at least 0.99 of offered
# delivered each way with 12 links. The control byte share is printed and judged, but this check does not
# depend on it.
TB_SMALL_RUN := --traffic=uniform,load=0.95,len=128-128 --seed=11 --warmup=10000 --cycles=60000 --drain=60000
.PHONY: tb-small
TESTS += tb-small

tb-small: $(TB_BIN)
	$(TB_RUN) $(TB_SMALL_RUN) --log=$(TB_BUILD)/$@-$(TB_DUT).log; status=$$?; [ $$status -eq 0 ] || [ $$status -eq 3 ]
	grep -q "small-packet throughput .* met " $(TB_BUILD)/$@-$(TB_DUT).log

# The long small-packet runs, outside CI: 128 and 64 bytes with 12 and 10 links, 200,000 cycles after warm-up
TB_SMALL_LONG := tb-small-128 tb-small-128-2down tb-small-64 tb-small-64-2down
.PHONY: $(TB_SMALL_LONG)

tb-small-128 tb-small-64: tb-small-%: $(TB_BIN)
	$(TB_RUN) --traffic=uniform,load=0.95,len=$*-$* --links=0xfff --seed=11 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-small-128-2down tb-small-64-2down: tb-small-%-2down: $(TB_BIN)
	$(TB_RUN) --traffic=uniform,load=0.95,len=$*-$* --links=0x3ff --seed=11 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# The same cases on the RTL top, and mode changes in mid-traffic through the registers, which only the RTL top
# makes: a link leaving the mask, 8 classes to 4 and back, the credit size up and down, the reorder timeout,
# and mesh mode to fabric and back. In tb-mode-xoff the DUT sends on links 8 and 9 only (the remote adapters
# on all 12) at 95% load. Both links are held under XOFF for 30,000 cycles from 1,000 cycles before the
# request, so cells wait in both queues, and the drain of link 8, which leaves the mask, must wait for them.
# The DUT sends in bursts as its grants arrive, so a hold that starts just before the request can find
# link 8's queue empty.
# A cell queued before the XOFF reached the DUT can leave after a later cell of its stream that went out on
# the other link, and it is then skipped on timeout. The harness ties the packets of such cells to the hold.
ifeq ($(TB_RTL),1)
TB_RTL_LONG := tb-incast-remote-rtl tb-incast-dut-rtl
# Lost returns repaired on the RTL top; 128-byte packets over every VOQ still miss their throughput
TB_RTL_NEW := tb-return-loss-rtl
TB_RTL_NEW_ISSUES := tb-small-rtl
TESTS += $(TB_RTL_NEW)
COVERAGE_RUNS += $(TB_RTL_NEW)
TB_MODE_RTL := tb-mode-links-rtl tb-mode-tcs-rtl tb-mode-credit-rtl tb-mode-reorder-rtl tb-mode-xoff-rtl \
	tb-mode-mesh-rtl
TB_MODE_RTL_ISSUES :=
TESTS += $(filter-out $(TB_MODE_RTL_ISSUES),$(TB_MODE_RTL))
COVERAGE_RUNS += $(filter-out $(TB_MODE_RTL_ISSUES),$(TB_MODE_RTL))
KNOWN_ISSUE_TESTS += $(TB_MODE_RTL_ISSUES) $(TB_RTL_NEW_ISSUES)
.PHONY: $(TB_RTL_LONG) $(TB_RTL_NEW) $(TB_RTL_NEW_ISSUES) $(TB_MODE_RTL)

$(TB_RTL_LONG) $(TB_RTL_NEW) $(TB_RTL_NEW_ISSUES): tb-%-rtl: obj/bcf_tb
	$(MAKE) tb-$* TB_DUT=rtl

# Received control messages dropped by age in the receive lanes while data cells reach the egress, and
# messages of classes 5 and 6 after a change to 4 classes, which must not count as malformed. Once the change
# is done, node 1 sends one control cell with a slow status of class 5 for port 3 (backlog 1, nothing
# received) and a grant of class 6 for the DUT's disabled VOQ toward it. The DUT must then grant that flow
# and count the grant in ING:0201 exactly once. The repeated resets run node 1 through three restarts.
TB_CONTROL_RTL := tb-late-class-rtl tb-ctl-age-rtl tb-system-restarts-rtl
TESTS += $(TB_CONTROL_RTL)
COVERAGE_RUNS += $(TB_CONTROL_RTL)
.PHONY: $(TB_CONTROL_RTL)

tb-ctl-age-rtl tb-system-restarts-rtl: tb-%-rtl: obj/bcf_tb
	$(MAKE) tb-$* TB_DUT=rtl

tb-late-class-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl --nodes=2 --traffic=lateclass,port=3 \
		--mode-change=tcs:4@1000 --warmup=0 --cycles=10000 --seed=3 --log=$(TB_BUILD)/$@.log

# The error program: packets the ingress must drop, malformed and misdirected control and data cells, CRC,
# framing and RX FIFO errors on the links, the reorder window's duplicate, stale, beyond-window and timeout
# cases, the store and multicast share filled, reassembly gaps, bad first_seg and idle packets, an excess
# return and cells while ENABLE is 0. Each counter is checked against the count the specification gives,
# as a change from a base read once first contact with every node is over.
.PHONY: tb-errors-rtl
TESTS += tb-errors-rtl
COVERAGE_RUNS += tb-errors-rtl

tb-errors-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl --nodes=16 --tcs=4 --traffic=single,node=1,port=0,load=0.3 \
		--delay=100-100 --inject=errors --warmup=0 --cycles=42000 --seed=3 --log=$(TB_BUILD)/$@.log

# Mode changes that flush. The DUT sends on links 8 and 9 only at half load, with DRAIN_TIMEOUT at 16
# cycles. Both links are held under XOFF from 1,000 cycles before link 8 leaves the mask. Spray puts a cell
# on a link under XOFF only when no link without XOFF has room, so with link 9 free, link 8's queue would be
# empty at the change. Link 8 then leaves the mask with cells in its queue, and the change to 4 classes
# finds classes 4 to 7 still queued behind link 9, so both changes flush: cells from the link queue
# (LINK:0C0E), packets from the VOQs (ING:0100), and packets of the closed classes offered meanwhile
# (ING:0005).
.PHONY: tb-flush-rtl
TESTS += tb-flush-rtl
COVERAGE_RUNS += tb-flush-rtl

tb-flush-rtl: obj/bcf_tb
	set -o pipefail; BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl --nodes=16 --dut-links=0x300 \
		--traffic=uniform,load=0.5 --warmup=2000 --cycles=12000 --seed=3 --fault=xoff:8@4000,xoff:9@4000 \
		--mode-change=links:0x200@5000,tcs:4@8000 --drain-timeout=16 --log=$(TB_BUILD)/$@.log | tee $(TB_BUILD)/$@.out
	grep -Eq "mode changes: [1-9][0-9,]* packets flushed \(ING:0100\), [1-9][0-9,]* cells flushed" $(TB_BUILD)/$@.out

TB_MODE_RUN := --nodes=16 --traffic=uniform,load=0.5 --warmup=5000 --cycles=40000 --seed=3

tb-mode-links-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl $(TB_MODE_RUN) --mode-change=links:0xeff@15000 --log=$(TB_BUILD)/$@.log

tb-mode-tcs-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl $(TB_MODE_RUN) --mode-change=tcs:4@15000,tcs:8@30000 --log=$(TB_BUILD)/$@.log

tb-mode-credit-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl $(TB_MODE_RUN) --mode-change=credit:4096@15000,credit:1024@30000 --log=$(TB_BUILD)/$@.log

tb-mode-reorder-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl $(TB_MODE_RUN) --mode-change=reorder:1024@15000 --log=$(TB_BUILD)/$@.log

tb-mode-xoff-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl --nodes=16 --dut-links=0x300 --traffic=uniform,load=0.95 --warmup=5000 --cycles=40000 --seed=3 \
		--fault=xoff:8@14000,xoff:9@14000 --mode-change=links:0x200@15000 --log=$(TB_BUILD)/$@.log

tb-mode-mesh-rtl: obj/bcf_tb
	BCF_COVERAGE_FILE=$(COVERAGE_DIR)/$@.dat obj/bcf_tb --dut=rtl --mode=mesh --peers=2 --tcs=4 --traffic=mix:64-9216 --seed=4 --warmup=5000 --cycles=30000 \
		--mode-change=mode:fabric@10000,mode:mesh@20000 --log=$(TB_BUILD)/$@.log
endif

# The runs of the requirements and the long directed runs, outside make test. Each exits non-zero on a
# mismatch (1), a refused option (2) or a missed target (3). TB_DUT=rtl runs them on the RTL top.
TB_LONG_RUNS := tb-uniform tb-uniform-2down tb-mcast-uniform tb-mesh tb-hotspot tb-isolation tb-single-voq \
	tb-system-reset
.PHONY: tb-runs $(TB_LONG_RUNS)

tb-runs: $(TB_LONG_RUNS)

tb-uniform: $(TB_BIN)
	$(TB_RUN) --mode=fabric --links=0xfff --tcs=8 --credit=2048 --traffic=uniform,load=0.95 --seed=11 \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-uniform-2down: $(TB_BIN)
	$(TB_RUN) --mode=fabric --links=0xfff --tcs=8 --credit=2048 --traffic=uniform,load=0.95 --seed=11 \
		--fault=linkdown:4@0,linkdown:9@0 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# Unicast at 95% load beside multicast of class 6 from every node, 0.006 beats per cycle at the DUT to groups
# of four, which asks about 1.4 times the class's MCAST_RATE of 1,024 (2 bytes per cycle), so the class stays
# backlogged and still drains within the run. Each copy is read from the buffer again, and the buffer reads
# one row per cycle, so beside 95% unicast the copies have only the few percent of reads that unicast leaves.
tb-mcast-uniform: $(TB_BIN)
	$(TB_RUN) --mode=fabric --links=0xfff --tcs=8 --credit=2048 \
		--traffic=uniform,load=0.95,mcast=0.006,fanout=4,mtc=6,mrate=1024 \
		--seed=11 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-mesh: $(TB_BIN)
	$(TB_RUN) --mode=mesh --peers=2 --tcs=4 --traffic=mix:64-9216 --seed=4 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-hotspot: $(TB_BIN)
	$(TB_RUN) --traffic=hotspot,port=5,srcs=8 --fault=linkdown:3@150000,crc:7@1e-4 --seed=2 \
		--log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-isolation: $(TB_BIN)
	$(TB_RUN) --traffic=hotspot,port=5,srcs=8 --seed=2 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-single-voq: $(TB_BIN)
	$(TB_RUN) --traffic=single,node=1,port=0 --seed=1 --log=$(TB_BUILD)/$@-$(TB_DUT).log

tb-system-reset: $(TB_BIN)
	$(TB_RUN) --system=4 --traffic=uniform --reset-at=80000 --log=$(TB_BUILD)/$@-$(TB_DUT).log

# The same with four Verilated bcf_top instances in one harness, joined through the fabric model
.PHONY: tb-system-reset-rtl
tb-system-reset-rtl: obj/bcf_tb
	$(MAKE) tb-system-reset TB_DUT=rtl
