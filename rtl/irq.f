irq/nd_irq_pkg.sv
irq/nd_irq.sv
