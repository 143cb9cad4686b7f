# Everything but the engines
read_slang -f syn/elab.f --top mly_top --blackboxed-module mly_tcpt
hierarchy -check -top mly_top
script syn/elab_checks.ys
