`verilator_config

// Planted fault M55 leaves the busy flags unread. Kept public, they stay in the root class, so
// its header and every file but one still hit the compiler cache.
public_flat_rd -module "sfec_ldctl" -var "engine_working"
