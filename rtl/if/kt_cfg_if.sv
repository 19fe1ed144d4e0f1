// Register state seen by the units
interface kt_cfg_if;
  import kt_pkg::*;

  world_cfg_t [NUM_WORLDS-1:0] world;

  modport regs(output world);
  modport unit(input world);
endinterface
