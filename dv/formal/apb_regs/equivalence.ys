# Only ports and flop outputs keep their names, so equiv_make pairs the state of the two
# designs and the induction uses it. The decode flops are left unpaired because the base
# revision loads them only while PSEL is high.
read_slang --top pg_apb_regs -G CHANNELS=2 -G PROFILE_COUNT=1 rtl/pg_pkg.sv rtl/pg_admission.sv build/formal/apb_regs/base/pg_profile_store.sv build/formal/apb_regs/base/pg_apb_channel.sv build/formal/apb_regs/base/pg_apb_regs.sv
prep -flatten -top pg_apb_regs
select -set keep i:* o:* t:$*dff* %co1:+[Q] %u
rename -hide w:* @keep %d
async2sync
rename pg_apb_regs gold
design -stash gold

read_slang --top pg_apb_regs -G CHANNELS=2 -G PROFILE_COUNT=1 rtl/pg_pkg.sv rtl/pg_admission.sv rtl/pg_profile_store.sv rtl/pg_apb_channel.sv rtl/pg_apb_regs.sv
prep -flatten -top pg_apb_regs
select -set keep i:* o:* t:$*dff* %co1:+[Q] %u
rename -hide w:* @keep %d
async2sync
rename pg_apb_regs gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/formal/apb_regs/unpaired.txt gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
