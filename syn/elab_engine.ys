# One engine on its own
read_slang -f syn/elab.f --top mly_tcpt
hierarchy -check -top mly_tcpt
script syn/elab_checks.ys
