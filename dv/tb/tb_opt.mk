# read by the bench's generated makefile after its own; the root file holds the test coroutine,
# about 200,000 lines in one function, which gcc needs half an hour for at -O1 and a few
# minutes at -O0, and which runs too seldom for its optimization to matter
Vcel_tb_top___024root__0.o: override OPT_FAST = -O0

# the precompiled header is built at -O1, which gcc refuses for a -O0 compile, so this file
# reads the header itself
Vcel_tb_top___024root__0.o: override VK_PCH_I_FAST =
