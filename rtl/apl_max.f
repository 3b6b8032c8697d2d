+define+APL_BUILD_SMALL
+define+APL_VRF_COUNT=1024
+define+APL_NODE_DEPTH_14=131072
+define+APL_ECMP_MAX_BUCKETS=256
+define+APL_ACL_GROUPS=8
-F apl_sources.f
