`verilator_config
// Keep one copy of the queue code for all 32 queues, to cut build time
no_inline -module "sx_dat_fq"
