# Reference model and constraint checker, built once as a library
ifndef GW_MODEL_MK
GW_MODEL_MK := 1

BUILD       ?= build
VERIF_BUILD := $(BUILD)/verif
VERIF_JOBS  ?= $(shell nproc)
VERIF_LOCK  := $(VERIF_BUILD)/.build.lock
VERIF_MAKE   = $(MAKE) --no-print-directory -j$(VERIF_JOBS) -f $(firstword $(MAKEFILE_LIST))

MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra
MODEL_HDR := $(wildcard dv/model/*.h)
MODEL_SRC := $(filter-out dv/model/selftest.cpp,$(wildcard dv/model/*.cpp))
MODEL_OBJ := $(patsubst dv/model/%.cpp,$(VERIF_BUILD)/model/%.o,$(MODEL_SRC))
MODEL_LIB := $(VERIF_BUILD)/model/libgwmodel.a

TESTS += model_selftest

$(VERIF_BUILD)/model/%.o: dv/model/%.cpp $(MODEL_HDR)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

$(VERIF_BUILD)/model/selftest: $(VERIF_BUILD)/model/selftest.o $(MODEL_LIB)
	$(CXX) -o $@ $^ -lcrypto

# Parallel tests share one build, so every build goes through one lock
test-model_selftest:
	@mkdir -p $(VERIF_BUILD)
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(VERIF_BUILD)/model/selftest
	$(VERIF_BUILD)/model/selftest

endif
