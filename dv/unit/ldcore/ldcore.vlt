`verilator_config

// Hundreds of RAM macro tiles compile once each instead of once per instance.
no_inline -module "fakeregfile_*"
no_inline -module "fakeram7_*"
