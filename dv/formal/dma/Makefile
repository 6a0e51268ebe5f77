ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/formal_dma

# proof name and sby task; each run must end in PASS
RUNS := dma_read:prove dma_read:cover dma_write:prove dma_write:order dma_write:once dma_write:cover

.PHONY: formal clean

formal:
	@mkdir -p $(BUILD)
	@status=0; for run in $(RUNS); do \
	  proof=$${run%%:*}; task=$${run##*:}; \
	  dir=$(BUILD)/$${proof}_$${task}; \
	  if sby -f -d $$dir $$proof.sby $$task > $$dir.log 2>&1 && grep -q "DONE (PASS" $$dir.log; then \
	    echo "PASS: $$proof $$task"; \
	  else \
	    echo "FAIL: $$proof $$task (see $$dir.log)"; status=1; \
	  fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
