# outputs in the combinational cone of the inputs, with every flop, latch and memory removed
yosys proc
yosys flatten
yosys opt_clean
yosys select -set state t:\$*ff* t:\$*dlatch* t:\$mem* t:\$sr
yosys tee -q -o $::env(PORTS_OUT).state select -count @state
yosys delete @state
yosys techmap
yosys opt_clean
yosys splitnets -ports
yosys tee -q -o $::env(PORTS_OUT).inputs select -list i:*
yosys tee -q -o $::env(PORTS_OUT).through select -list i:* %co* o:* %i
