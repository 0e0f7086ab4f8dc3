yosys -import
lassign $argv clock reset_n idle cycles

# Simulation takes legacy assertion cells only, and reset must act at once.
async2sync
chformal -lower

connect -set $idle 1'1
sim -clock $clock -resetn $reset_n -rstlen 2 -n $cycles -w -q
connect -unset $idle
