# Reference model and its self-test
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
MODEL_BUILD := build/model
MODEL_HDRS := $(wildcard dv/model/*.h)
MODEL_SRCS := $(filter-out dv/model/model_test.cpp,$(wildcard dv/model/*.cpp))
MODEL_OBJS := $(patsubst dv/model/%.cpp,$(MODEL_BUILD)/obj/%.o,$(MODEL_SRCS))
MODEL_LIB := $(MODEL_BUILD)/libbcf_model.a
MODEL_LDLIBS := -lz

.PHONY: test-model
TESTS += test-model

$(MODEL_BUILD)/obj/%.o: dv/model/%.cpp $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/model_test: dv/model/model_test.cpp $(MODEL_LIB) $(MODEL_HDRS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model $< $(MODEL_LIB) $(MODEL_LDLIBS) -o $@

test-model: $(MODEL_BUILD)/model_test
	$(MODEL_BUILD)/model_test $(MODEL_BUILD)/model_test.log

# Four restarts of a peer bring back the incarnation its peers hold, so the restarted node must tell the
# cells sent to its earlier incarnation by the answer bit alone
.PHONY: test-model-restart-same
TESTS += test-model-restart-same

test-model-restart-same: $(MODEL_BUILD)/model_test
	$(MODEL_BUILD)/model_test $(MODEL_BUILD)/model_test-restart-same.log restart-same
