# Read after a bench's Vtb.mk: the simulator's runtime alone, copied to RUNTIME_DIR

.PHONY: runtime

runtime: $(VK_GLOBAL_OBJS)
	cp $^ $(RUNTIME_DIR)
