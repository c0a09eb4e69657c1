rtl/cdc/vtm_apb_cdc.sv
