rtl/sync/oui_sync.sv
