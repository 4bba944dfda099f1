# Read after a bench's Vtb.mk: the testbench group at the level of the slow classes

Vtb_vm_classes_bench.o: override OPT_FAST = $(OPT_SLOW)
Vtb_vm_classes_bench.o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
Vtb_vm_classes_bench.o: $(VK_PCH_H).slow.gch

# Where both levels agree, the slow classes take the fast classes' precompiled header
# rather than a second copy of it
ifeq ($(OPT_FAST),$(OPT_SLOW))
$(VK_PCH_H).slow.gch: $(VK_PCH_H).fast.gch
	ln -sf $< $@
endif
