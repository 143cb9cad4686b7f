# Loops across modules, with the remainder of the engine checked on its own in every engine instance.
# Loops are found as strongly connected components, because check on the flattened block ran past
# 16 GB; undriven and multiply driven nets are checked per part and across modules by the lint.
flatten
select -assert-none t:mly_tcpt
hierarchy -top mly_top
scc -select
select -assert-none %
