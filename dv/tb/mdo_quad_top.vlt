`verilator_config

// Keep the four engines as one shared class, so the C++ of the quad build is
// about the size of a single-engine build.
no_inline -module "mdo_coe_top"
