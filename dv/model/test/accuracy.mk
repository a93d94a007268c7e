# Model accuracy on every scene at the test sizes, at 256x64 and at 640 and 1920 wide, not in CI

ACC_BUILD := build/accuracy
ACC_SRCS := $(MODEL_DIR)/csd_stages.cpp $(MODEL_DIR)/csd_model.cpp $(MODEL_DIR)/csd_scene.cpp \
            $(MODEL_DIR)/csd_check.cpp $(MODEL_DIR)/csd_depth.cpp \
            $(MODEL_DIR)/test/accuracy.cpp

# size, generator D_MAX, then the build: W_MAX H_MAX D_MAX LANES
ACC_RUNS := 128x64:63:256:128:63:4 256x64:63:256:128:63:4 256x128:63:256:128:63:4 \
            640x128:63:640:480:63:2 1920x128:255:1920:1440:255:8

.PHONY: accuracy
accuracy:
	@rm -rf $(ACC_BUILD); mkdir -p $(ACC_BUILD)
	@$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(ACC_BUILD)/accuracy $(ACC_SRCS)
	@status=0; \
	for run in $(ACC_RUNS); do \
	  IFS=: read size dmax wmax hmax bdmax lanes <<< "$$run"; \
	  out=$(ACC_BUILD)/scenes_$$size; \
	  if ! python3 $(SCENES_PY) --config $(SCENES_JSON) --out $$out --size $$size --d-max $$dmax > /dev/null; then \
	    echo "FAIL scene generation at $$size"; status=1; continue; \
	  fi; \
	  echo "scenes at $$size"; \
	  $(ACC_BUILD)/accuracy $$wmax $$hmax $$bdmax $$lanes $$out/*.scn || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "accuracy report done"; else echo "FAIL accuracy report"; exit 1; fi
