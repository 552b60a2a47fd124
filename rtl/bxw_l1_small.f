+define+BXW_SMALL
-F bxw_l1_common.f
