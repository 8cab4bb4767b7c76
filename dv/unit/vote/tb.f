-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
-F ../../../rtl/vote.f
tb_vote.sv
