[gold]
read_verilog -Irtl/include gold/dbf_mont_mul.v gold/dbf_p2u_mul_lo.v gold/dbf_p2u_setup.v
prep -flatten -top dbf_p2u_setup
memory_map
opt -fast

[gate]
read_verilog -Irtl/include gold/dbf_mont_mul.v gold/dbf_p2u_mul_lo.v gate/dbf_p2u_setup.v
prep -flatten -top dbf_p2u_setup
memory_map
opt -fast

# the multiplier operands stay inside the cones of the partial products,
# because the mutated default of b is harmless only where a is zero.
[match *]
gold-nomatch issue_a
gold-nomatch issue_b
gold-nomatch u_mont.a
gold-nomatch u_mont.b
gate-nomatch issue_a
gate-nomatch issue_b
gate-nomatch u_mont.a
gate-nomatch u_mont.b

[collect *]
join *

# abc merges the two copies of each multiplier by SAT sweeping before PDR,
# which an SMT solver does not manage within minutes.
[strategy sby]
use sby
depth 1
engine abc fraig; pdr
