rtl/erm_rst_sync.v
