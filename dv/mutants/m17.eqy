[gold]
read_slang @ROOT@/rtl/pkg/nd_pkg.sv @ROOT@/rtl/lib/nd_secded_pkg.sv @ROOT@/rtl/lsu/nd_lsu_pkg.sv @ROOT@/rtl/mpu/nd_mpu_pkg.sv @ROOT@/rtl/mpu/nd_mpu_check.sv @ROOT@/rtl/lsu/nd_agu.sv @ROOT@/rtl/lsu/nd_agu_check.sv @ROOT@/rtl/lib/nd_secded_enc.sv @ROOT@/rtl/lib/nd_secded_dec.sv @ROOT@/rtl/lsu/nd_lsu.sv --top nd_lsu
prep -top nd_lsu

[gate]
read_slang @ROOT@/rtl/pkg/nd_pkg.sv @ROOT@/rtl/lib/nd_secded_pkg.sv @ROOT@/rtl/lsu/nd_lsu_pkg.sv @ROOT@/rtl/mpu/nd_mpu_pkg.sv @ROOT@/rtl/mpu/nd_mpu_check.sv @ROOT@/rtl/lsu/nd_agu.sv @ROOT@/rtl/lsu/nd_agu_check.sv @ROOT@/rtl/lib/nd_secded_enc.sv @ROOT@/rtl/lib/nd_secded_dec.sv @BUILD@/mutants/m17-equiv/nd_lsu.sv --top nd_lsu
prep -top nd_lsu

[strategy sat]
use sat
depth 5
