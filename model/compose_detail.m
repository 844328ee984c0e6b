-- compositional check: cluster 0 whole with two L1s, cluster 1 abstracted

const
  CLUSTER_COUNT: 2;
  CORE_COUNT: 2;
  FABRIC_SLOTS: 8;
  RSP_SLOTS: 2;
  SNP_SLOTS: 2;
  SRSP_SLOTS: 3;
  TAG_MOD: 2;
  REPLAY_BUDGET: 0;
  REPLAY_TO_HOME: false;
  REPLAY_FORWARDS: false;
  CHECK_PROGRESS: false;
  CONCRETE_COUNT: 1;
  LEMMA_WB_EXCLUSIVE: true;
  RESET_BUDGET: 0;
