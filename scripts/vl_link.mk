# Links another test bench against the model of a Verilator build folder. It is
# read after the folder's own makefile, in that folder:
#   make -C <folder> -f V<top>.mk -f vl_link.mk link LINK_OUT=<executable>
#     LINK_CLASSES="<objects without .o>" [LINK_DIRS="<more source folders>"]
# The objects are compiled with the folder's flags, so the executable runs the
# very model that the folder's own executable runs.

VPATH += $(LINK_DIRS)
LINK_OBJS := $(addsuffix .o,$(LINK_CLASSES))

.PHONY: link

link: $(LINK_OUT)

# The folder's own test bench files are compiled with OPT_FAST last, so these are too
$(addsuffix .o,$(filter-out $(VM_USER_CLASSES),$(LINK_CLASSES))): %.o: %.cpp
	$(OBJCACHE) $(CXX) $(CXXFLAGS) $(CPPFLAGS) $(OPT_FAST) -c -o $@ $<

$(LINK_OUT): $(LINK_OBJS) $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a
	$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) $(SC_LIBS) -o $@
