-F ../../../rtl/nd_top.f
-F checkers.f
-F ../aslot/checkers.f
-F ../commit/checkers.f
-F ../vote/checkers.f
-F ../axi/checkers.f
-F ../dtcm/checkers.f
-F ../fetch/checkers.f
tb_core.sv
