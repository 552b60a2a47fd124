-F bxw_l1_common.f
