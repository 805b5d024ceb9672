hierarchy -top euf_fml_sample
prep -top euf_fml_sample
memory_map
setundef -zero -init
setundef -zero

# BIT LEVEL
# The four tiles share their modules, so gates are mapped before flattening. The proof flow
# would map after this script and leave the undefined bits of wide selects in place, which the
# AIG writer refuses, so they are tied to zero here.
wreduce
peepopt
opt_clean
techmap
opt_expr
opt_clean
setundef -zero
flatten
setundef -zero -init
opt_expr
opt_clean
