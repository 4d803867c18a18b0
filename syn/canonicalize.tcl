# read_slang turns case-statement tables (pg_sine_table) into ROMs. Map them
# to logic here so that the memory size check only sees real arrays.
yosys memory_map -rom-only
yosys opt -fast
