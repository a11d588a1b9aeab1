lam_pkg.sv
// common (infra)
// alu (ALU designer)
// slice: memory manager and responses (memory/response designer)
// slice: core (slice designer)
// front end and top (front designer)
