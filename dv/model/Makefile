# =============================================================================
# Makefile  Reference model library and its self-test
# =============================================================================

ROOT     := $(abspath ../..)
BUILD    := $(ROOT)/build/model
CXX      ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -g

include $(ROOT)/dv/ccache.mk

SOURCES  := cq_geometry.cpp cq_engine.cpp cq_model.cpp
OBJECTS  := $(SOURCES:%.cpp=$(BUILD)/%.o)
LIBRARY  := $(BUILD)/libcqmodel.a
TEST_BIN := $(BUILD)/cq_model_test

.PHONY: all lib test clean

all: lib

lib: $(LIBRARY)

$(BUILD)/%.o: %.cpp cq_model.h
	@mkdir -p $(BUILD)
	$(OBJCACHE) $(CXX) $(CXXFLAGS) -c $< -o $@

$(LIBRARY): $(OBJECTS)
	ar rcs $@ $^

$(TEST_BIN): cq_model_test.cpp $(LIBRARY) cq_model.h
	$(CXX) $(CXXFLAGS) -I. $< $(LIBRARY) -o $@

test: $(TEST_BIN)
	$(TEST_BIN)

clean:
	rm -rf $(BUILD)
