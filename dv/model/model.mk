ifndef MODEL_MK_INCLUDED
MODEL_MK_INCLUDED := 1

MODEL_SRC_DIR := dv/model
MODEL_BUILD_DIR := $(or $(BUILD),build)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -MMD -MP

MODEL_LIB_SOURCES := $(filter-out $(MODEL_SRC_DIR)/test_model.cc,$(wildcard $(MODEL_SRC_DIR)/*.cc))
MODEL_LIB_OBJECTS := $(patsubst $(MODEL_SRC_DIR)/%.cc,$(MODEL_BUILD_DIR)/%.o,$(MODEL_LIB_SOURCES))
MODEL_LIB := $(MODEL_BUILD_DIR)/libclw_model.a
MODEL_TEST := $(MODEL_BUILD_DIR)/test_model

.PHONY: model_lib test_model

model_lib: $(MODEL_LIB)

# Several test steps build the library in parallel make runs, so every
# output is written under a temporary name and renamed into place.
$(MODEL_BUILD_DIR)/%.o: $(MODEL_SRC_DIR)/%.cc
	@mkdir -p $(MODEL_BUILD_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -MT $@ -MF $(@:.o=.d).$$$$ -c $< -o $@.$$$$ && \
	  mv -f $(@:.o=.d).$$$$ $(@:.o=.d) && mv -f $@.$$$$ $@

$(MODEL_LIB): $(MODEL_LIB_OBJECTS)
	ar rcs $@.$$$$ $^ && mv -f $@.$$$$ $@

$(MODEL_TEST): $(MODEL_BUILD_DIR)/test_model.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

test_model: $(MODEL_TEST)
	$(MODEL_TEST)

-include $(wildcard $(MODEL_BUILD_DIR)/*.d)

endif
