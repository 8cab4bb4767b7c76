-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
-F ../../../rtl/irq.f
../../../rtl/irq/nd_irq_checker.sv
../../../rtl/irq/nd_irq_bind.sv
tb_irq.sv
