+define+APL_BUILD_SCALE16
-F apl_sources.f
