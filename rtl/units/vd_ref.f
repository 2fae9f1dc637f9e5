../vd_ref_slot.sv
../vd_ref_upd.sv
../vd_ref.sv
