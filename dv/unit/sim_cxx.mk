# read after V<top>.mk of a unit bench whose fast and slow files take the same flags (-O0)

# The slow files load the fast files' precompiled header instead of one of their own, which
# saves a header compile of 3 to 10 CPU s per bench.
$(VK_PCH_H).slow.gch: $(VK_PCH_H).fast.gch
	ln -sf $< $@
