# The two release flops of the reset synchronizer are identical, and opt_merge
# would fold them into one, which would put TREADY back on the reset tree.
# read_slang drops the keep attribute of the source, so it is set here before
# the first opt pass. It also names each module after its instance path,
# hence the wildcard.
yosys setattr -set keep 1 pg_reset_sync*/w:rst_sync_n %ci1 pg_reset_sync*/w:reset_port_ready %ci1 %u

# read_slang turns case-statement tables (pg_sine_table) into ROMs. Map them
# to logic here so that the memory size check only sees real arrays.
yosys memory_map -rom-only
yosys opt -fast
