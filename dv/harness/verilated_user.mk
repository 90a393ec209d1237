# Read by the Verilator builds after the generated makefile. TB_CFLAGS (the
# size point and testbench defines) reach the testbench objects only, so the
# run-time library objects of every build are alike and ccache serves them.
$(VK_USER_OBJS): CPPFLAGS += $(TB_CFLAGS)
