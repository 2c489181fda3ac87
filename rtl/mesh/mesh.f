fm_router.sv
