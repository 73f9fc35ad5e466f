MODEL_DIR := build/model
MODELS := sbr_credit sbr_seq
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model
model: $(MODELS:%=$(MODEL_DIR)/%)
	@for m in $(MODELS); do \
	  echo "model $$m"; \
	  timeout 300 $(MODEL_DIR)/$$m > $(MODEL_DIR)/$$m.log 2>&1; \
	  status=$$?; \
	  grep "states," $(MODEL_DIR)/$$m.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$$m.log; then \
	    tail -n 40 $(MODEL_DIR)/$$m.log; \
	    echo "FAIL $$m (exit $$status)"; \
	    exit 1; \
	  fi; \
	done

$(MODEL_DIR)/%.c: dv/murphi/%.m
	@mkdir -p $(MODEL_DIR)
	rumur --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

.PRECIOUS: $(MODEL_DIR)/%.c
