vgd_cpl_cq.sv
vgd_cpl_tag.sv
vgd_cpl_req.sv
vgd_cpl_replay.sv
vgd_cpl_page.sv
vgd_cpl_record.sv
vgd_cpl.sv
