-- compositional check: the home whole, all three clusters abstracted

const
  CLUSTER_COUNT: 3;
  CORE_COUNT: 1;
  FABRIC_SLOTS: 10;
  RSP_SLOTS: 2;
  SNP_SLOTS: 2;
  SRSP_SLOTS: 3;
  TAG_MOD: 2;
  REPLAY_BUDGET: 0;
  REPLAY_TO_HOME: false;
  REPLAY_FORWARDS: false;
  CHECK_PROGRESS: true;
  CONCRETE_COUNT: 0;
  LEMMA_WB_EXCLUSIVE: true;
  RESET_BUDGET: 0;
