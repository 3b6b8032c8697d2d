+define+APL_BUILD_SMALL
-F apl_sources.f
