fm_vector_pkg.sv
fm_fp_pkg.sv
fm_vsb.sv
fm_vbank_arbiter.sv
fm_vseq.sv
fm_vpipe.sv
fm_valu_element.sv
fm_valu_ctrl.sv
fm_vfadd.sv
fm_vreduce.sv
fm_vmul.sv
fm_vfpu_fma.sv
fm_vfpu_dot2.sv
fm_vfpu_convert.sv
fm_vfpu.sv
fm_nlu_fp_front.sv
fm_nlu_bf16_round.sv
fm_nlu.sv
fm_vlane.sv
fm_vlsu_check.sv
fm_vlsu_gen.sv
fm_vlsu_port.sv
fm_vlsu_commit.sv
fm_vlsu.sv
fm_vector.sv
