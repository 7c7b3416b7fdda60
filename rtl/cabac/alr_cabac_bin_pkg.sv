// States of the CU binarizer, shared by its sequencer and command blocks
package alr_cabac_bin_pkg;

  typedef enum logic [5:0] {
    BIdle,
    BStart,
    BSaoMergeLeft,
    BSaoMergeUp,
    BSaoType,
    BSaoOffset,
    BSaoTail,
    BCuRead,
    BCuWait,
    BSplit32,
    BSplit16,
    BSkip,
    BPredMode,
    BPart,
    BPrevIntra,
    BIntraMode,
    BChroma,
    BMergeFlag,
    BMergeIdx,
    BMvdGt0X,
    BMvdGt0Y,
    BMvdGt1X,
    BMvdGt1Y,
    BMvdY,
    BMvp,
    BRqt,
    BTreeStart,
    BTree,
    BCuDone,
    BEnd,
    BStr
  } bin_state_e;

endpackage
