// States of the residual coder, shared by its sequencer and its sub-block map
package alr_cabac_resid_pkg;

  typedef enum logic [4:0] {
    RIdle,
    RScan,
    RFind,
    RLastWait,
    RLastRead,
    RLastLoad,
    RLastX,
    RLastY,
    RLastSuffix,
    RSbStart,
    RSig,
    RGt1,
    RGt2,
    RSign,
    RRem
  } resid_state_e;

endpackage
