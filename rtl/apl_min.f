+define+APL_BUILD_SMALL
+define+APL_VRF_COUNT=1
+define+APL_NODE_DEPTH=32
+define+APL_EXT_DEPTH=32
-F apl_sources.f
