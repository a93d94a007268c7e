# Reference model self-test, run from the repository root

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_SRCS := $(MODEL_DIR)/csd_stages.cpp $(MODEL_DIR)/csd_model.cpp $(MODEL_DIR)/csd_scene.cpp \
              $(MODEL_DIR)/csd_check.cpp $(MODEL_DIR)/csd_depth.cpp
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -Werror -I$(MODEL_DIR)
SCENES_PY := dv/tests/cases/scenes.py
SCENES_JSON := dv/tests/cases/scenes.json

UNIT_TESTS += test-model

.PHONY: test-model

# The scenes are generated twice to check that the generator is deterministic.
# Every step runs inside one shell so that the last line is the verdict.
test-model:
	@rm -rf $(MODEL_BUILD)/scenes $(MODEL_BUILD)/scenes_again; mkdir -p $(MODEL_BUILD); \
	status=0; \
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(MODEL_BUILD)/model_test $(MODEL_SRCS) \
	  $(MODEL_DIR)/test/model_test.cpp || status=1; \
	if [ $$status -eq 0 ]; then \
	  python3 $(SCENES_PY) --config $(SCENES_JSON) --out $(MODEL_BUILD)/scenes > /dev/null && \
	  python3 $(SCENES_PY) --config $(SCENES_JSON) --out $(MODEL_BUILD)/scenes_again > /dev/null || status=1; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  if diff -r $(MODEL_BUILD)/scenes $(MODEL_BUILD)/scenes_again > /dev/null; then \
	    echo "scene generator deterministic"; \
	  else \
	    echo "FAIL scene generator not deterministic"; status=1; \
	  fi; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  $(MODEL_BUILD)/model_test $(MODEL_BUILD)/scenes/*.scn || status=1; \
	fi; \
	if [ $$status -eq 0 ]; then echo "PASS test-model"; else echo "FAIL test-model"; exit 1; fi
