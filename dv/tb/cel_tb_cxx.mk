# read after V<top>.mk in a bench's object folder

# Each test process of a bench is one coroutine with every task it calls inlined, and the largest
# takes minutes to compile at -O1 alone. These files hold test code and no RTL, so they are
# compiled like the slow files, with their header. A file is one of them when most of its lines
# are in coroutines.
TB_PROCESS_AWK := FNR == 1 { if (co > fn) print name; name = FILENAME; co = 0; fn = 0; kind = "" } \
  /^[A-Za-z].*\) \{$$/ { kind = ($$1 == "VlCoroutine") ? "co" : "fn" } \
  kind == "co" { co++ } \
  kind == "fn" { fn++ } \
  END { if (co > fn) print name }
TB_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(shell awk '$(TB_PROCESS_AWK)' $(addsuffix .cpp,$(VM_FAST))))

$(TB_PROCESS_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(TB_PROCESS_OBJS): private override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TB_PROCESS_OBJS): $(VK_PCH_H).slow.gch
