# Loops across modules, with the remainder of the engine checked on its own in every engine instance
flatten
select -assert-none t:mly_tcpt
hierarchy -top mly_top
check -assert
