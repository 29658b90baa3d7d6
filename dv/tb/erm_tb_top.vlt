`verilator_config
// Lane trees of erm_stage
//
// Each tree node is assigned from two other nodes of the same array. With line coverage on,
// the tool takes that for a combinational loop, gives the stage a hybrid trigger and then
// evaluates every lane cell in its active region as well as in the NBA region. One variable
// per node makes the tree acyclic without changing what it computes.
split_var -module "erm_stage" -var "stg_node_fail"
split_var -module "erm_stage" -var "stg_node_lane"
split_var -module "erm_stage" -var "stg_node_type"
