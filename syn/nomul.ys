read:
# right after reading, before any pass could turn a product into a shift
select -assert-none t:$mul t:$div t:$mod t:$divfloor t:$modfloor t:$pow
hierarchy -check
proc
select -assert-none t:$mul t:$div t:$mod t:$divfloor t:$modfloor t:$pow

coarse:
opt_expr
opt_clean
check -assert
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean

# coarse netlist, stopped before alumacc and techmap
select -assert-none t:$mul t:$div t:$mod t:$divfloor t:$modfloor t:$pow
stat
